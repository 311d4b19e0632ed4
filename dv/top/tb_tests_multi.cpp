#include <algorithm>
#include <array>
#include <functional>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "tb_multi.h"
#include "tb_plan.h"
#include "tb_probe.h"
#include "tb_tests.h"

namespace tb {

namespace {

std::string fmt(const char* f, double a, double b = 0, double c = 0, double d = 0) {
  char buf[256];
  std::snprintf(buf, sizeof(buf), f, a, b, c, d);
  return buf;
}

int plusarg(Env& env, const char* name, int fallback) {
  const std::string prefix = std::string(name) + "=";
  const char* arg = env.ctx->commandArgsPlusMatch(prefix.c_str());
  if (arg == nullptr || arg[0] == '\0') return fallback;
  return std::atoi(arg + prefix.size() + 1);
}

// TWO 100 MHZ CARRIERS, 16 LAYERS, 256-QAM, LAST LLR PER SYMBOL
void run_throughput2(Env& env, bool burst) {
  Multi m(env);
  const int sym = 11400;
  const int symbols = std::min(14, plusarg(env, "symbols", 14));
  m.bring_up(0x3, sym, [burst](int, mtr::TenantCfg& c) {
    c.rsv = 5700;
    c.rate = burst ? 128 : 100;
    c.ul_deadline = 2 * sym;
  });
  env.watchdog_cycles = 100000;

  // Both banks, 69 groups each
  const int s1 = (env.slot() + 1) & 0xFF;
  std::vector<mtr::Rng> rng;
  for (int t = 0; t < 2; ++t) rng.emplace_back(env.seed * 1000003ull + uint64_t(t));
  std::vector<EstJob> est;
  for (int t = 0; t < 2; ++t) est.push_back(m.make_est(t, s1, kLay, 0xF, 0, 273, rng[t]));
  for (int t = 0; t < 2; ++t) m.start_est(t, est[t], true);
  m.finish_est({{0, &est[0]}, {1, &est[1]}}, 200000);
  env.note("both banks ready");

  // One job per carrier and symbol
  std::vector<Stream> jobs;
  jobs.reserve(size_t(2 * symbols));
  for (int k = 0; k < symbols; ++k) {
    for (int t = 0; t < 2; ++t) jobs.push_back(m.make_ul(t, est[t], s1, k, 0, 273, mtr::MOD_QAM256, rng[t]));
  }
  for (Stream& s : jobs) {
    m.track(&s);
    m.expect(s);
    m.b.push_ok(s.tenant, s.job.desc);
  }
  env.sink.stall_prob = 0.10;

  // The FFT output of both carriers follows every symbol strobe.
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot != s1 || symbol >= symbols) return;
    for (int t = 0; t < 2; ++t) {
      const Stream& s = jobs[size_t(2 * symbol + t)];
      if (burst)
        m.schedule(s, cycle + 16 + uint64_t(t), 0.5);
      else
        m.schedule(s, cycle + 16 + uint64_t(t), 0.385);
    }
  };
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);

  const uint64_t end = env.cycle() + uint64_t(symbols + 3) * sym;
  while (m.b.packets_pending() && env.cycle() < end && !env.failed()) {
    env.step();
    m.b.check_packets();
  }
  env.on_strobe = nullptr;
  m.b.drain(1000);
  for (int t = 0; t < 2; ++t) m.b.check_completions(t, 20000);

  // Latency per symbol over both carriers
  int missed = 0;
  for (int k = 0; k < symbols; ++k) {
    uint64_t first = ~0ull;
    uint64_t last = 0;
    bool complete = true;
    for (int t = 0; t < 2; ++t) {
      const Stream& s = jobs[size_t(2 * k + t)];
      const LlrPacket* p = m.packet_of(t, size_t(k));
      if (s.accepted.empty() || p == nullptr) {
        complete = false;
        continue;
      }
      first = std::min(first, s.accepted.front());
      last = std::max(last, p->last_cycle);
    }
    if (!complete) {
      env.fail("symbol " + std::to_string(k) + " incomplete");
      ++missed;
      continue;
    }
    const double latency = double(last - first);
    char buf[160];
    std::snprintf(buf, sizeof(buf), "MEASURE %s symbol %d: last LLR %.0f cycles after the first subcarrier (target 11400)",
                  env.test_name.c_str(), k, latency);
    env.note(buf);
    if (latency > 11400) {
      ++missed;
      env.note(fmt("miss: symbol %.0f latency %.0f cycles", k, latency));
    }
  }
  env.note(fmt("llr_m beats %.0f, cycles with TVALID and TREADY low %.0f, drops tenant 0 %.0f, tenant 1 %.0f",
               double(env.sink.beats), double(env.sink.valid_not_ready), double(env.read(tenant_reg(0, kCntDrop))),
               double(env.read(tenant_reg(1, kCntDrop)))));
  if (missed) env.fail(std::to_string(missed) + " of " + std::to_string(symbols) + " symbols missed 11,400 cycles");
}

void test_throughput2(Env& env) { run_throughput2(env, false); }
void test_throughput2_burst(Env& env) { run_throughput2(env, true); }


// ISOLATION SCENARIOS
// Tenant A (0) misbehaves, tenant B (1) runs the same seeded workload with and
// without A. B's packets and entries must match the model and each other.

struct Sizing {
  int sym;
  int b_prbs, b_layers;
  int a_prbs, a_layers, a_layers_new;
  unsigned a_mask_new;
  int a_jobs;  // A's UL jobs per symbol at peak load
  int symbols;  // long symbols per slot
  // The four-tenant mix: B a 100 MHz carrier, A 40 MHz, and two steady tenants
  // C (40 MHz, MMSE) and D (20 MHz, ADMM at K = 3).
  bool mix = false;
  int c_prbs = 0, d_prbs = 0;
  // The mix with ADMM load: A and D run ADMM and C AUTO at K = 8 (AdmmMix).
  bool admm = false;
  int iter = 1;
};

Sizing sizing() {
  if (kFullSize) return {11400, 48, 16, 64, 16, 8, 0x3, 6, 3};
  return {3000, 24, 4, 32, 4, 2, 0x1, 4, 3};
}

// The layout build runs the mix on half the carriers at half the rates, because the ring check
// of four tenants at 100 + 40 + 40 + 20 asks for more than the 2,048 entries there.
Sizing mix_sizing() {
  Sizing z = kFullSize ? Sizing{11400, 273, 16, 100, 16, 8, 0x3, 1, 3} : Sizing{3000, 26, 4, 16, 4, 2, 0x1, 1, 3};
  z.mix = true;
  z.c_prbs = kFullSize ? 106 : 12;
  z.d_prbs = kFullSize ? 51 : 6;
  return z;
}

// Mix settings per tenant A, B, C, D: RATE, reservation, cmem partition, egress partition.
struct MixTenant {
  int rate, rsv, cmem_base, cmem_limit, egr_size;
};
MixTenant mix_tenant(int t) {
  static const MixTenant full[4] = {
      {40, 2000, 0, 2500, 768}, {100, 4000, 2500, 5956, 2048}, {40, 2000, 5956, 7312, 768}, {20, 2400, 7312, 8192, 512}};
  static const MixTenant layout[4] = {
      {20, 500, 0, 64, 768}, {50, 1000, 64, 168, 2048}, {20, 500, 168, 216, 768}, {10, 600, 216, 256, 512}};
  return kFullSize ? full[t] : layout[t];
}
const int kMixIter = 3;

Sizing admm_sizing() {
  const AdmmMix x = admm_mix();
  Sizing z = kFullSize ? Sizing{11400, 273, 16, 40, 16, 8, 0x3, 1, 3} : Sizing{3000, 48, 4, 16, 4, 2, 0x1, 1, 3};
  z.sym = x.sym;
  z.b_prbs = x.job_prbs[1];
  z.a_prbs = x.job_prbs[0];
  z.c_prbs = x.job_prbs[2];
  z.d_prbs = x.job_prbs[3];
  z.mix = true;
  z.admm = true;
  z.iter = x.iter;
  return z;
}

// Tenant settings of the mix with ADMM load, the reservations of B, C and D at their largest job costs.
MixTenant admm_tenant(const mtr::Sizes& sz, const Sizing& z, int t) {
  const AdmmMix x = admm_mix();
  mtr::TenantCfg c;
  c.admm_budget = x.kind[t] == mtr::KIND_AUTO ? x.budget : 0;
  mtr::Desc d;
  d.nprb = t == 1 ? z.b_prbs : t == 2 ? z.c_prbs : z.d_prbs;
  d.kind = x.kind[t];
  d.iter = x.kind[t] == mtr::KIND_MMSE ? 1 : x.iter;
  const int rsv = t == 0 ? x.rsv_a : int(mtr::job_cost(sz, d, c));
  return {x.rate[t], rsv, x.cmem[t], x.cmem[t + 1], x.egress[t]};
}

// Plain scenarios: B's rate is drawn up to kBRateMax, and A declares the rest of the array
// and sends at that rate. B's RSV is the least that passes the share check at kBRateMax.
const int kBRateMax = 119;
const int kARate = 256 - kBRateMax - 8;

void plain_shares(const mtr::Sizes& sz, int sym, int& rsv_a, int& rsv_b) {
  for (rsv_b = sym / 3; rsv_b < sym; rsv_b += 1 << mtr::kQShift) {
    rsv_a = sym - rsv_b;
    if (mtr::share_rsv_min(sz, kBRateMax, mtr::turn_quantum(rsv_a)) <= rsv_b &&
        mtr::share_rsv_min(sz, kARate, mtr::turn_quantum(rsv_b)) <= rsv_a)
      return;
  }
}

struct BRecord {
  std::vector<std::vector<uint32_t>> packets;  // words of every beat, then status
  std::vector<uint32_t> entries;
  int worst_margin = 1 << 30;
  int ring_margin = 1 << 30;  // of the steady ADMM and AUTO tenants to their ring bounds
};

enum BadPush { kBadPrb, kBadLayers, kBadType, kBadWindow, kBadKinds };

struct ScenarioPlan {
  uint64_t seed;
  int b_rate;                  // 1/256 vectors per cycle
  std::vector<std::array<int, 3>> b_jobs[2];  // per slot: prb0, nprb, mod
  int a_short_job;             // A job (slot 1 index) that gets part of its vectors
  int a_short_count;
  int a_malformed;             // A job of slot 1 pushed with the wrong layer count
  int stall_from, stall_to;    // strobe indices of the credit hold
  int reset_strobe;            // soft reset after this strobe index
  int reset_delay;
  int a_bundle_new;
  std::vector<std::pair<int, BadPush>> bad;  // strobe index, kind
};

ScenarioPlan plan_scenario(uint64_t seed, const Sizing& z) {
  mtr::Rng r(seed * 0x2545F4914F6CDD1Dull + 7);
  ScenarioPlan p;
  p.seed = seed;
  p.b_rate = 80 + r.below(kBRateMax - 79);
  if (z.mix) p.b_rate = std::min(p.b_rate, mix_tenant(1).rate);
  if (z.admm) p.b_rate = std::min(p.b_rate, admm_mix().rate[1]);
  for (int s = 0; s < 2; ++s) {
    for (int k = 0; k < z.symbols; ++k) {
      int nprb = 1 + r.below(z.b_prbs);
      int prb0 = r.below(z.b_prbs - nprb + 1);
      p.b_jobs[s].push_back({prb0, nprb, r.below(4)});
    }
  }
  p.a_short_job = r.below(z.symbols * z.a_jobs);
  p.a_short_count = 12 * r.below(z.a_prbs);
  p.a_malformed = r.below(z.symbols * z.a_jobs);
  p.stall_from = r.below(z.symbols);
  p.stall_to = p.stall_from + 1 + r.below(z.symbols + 1);
  p.reset_strobe = 1 + r.below(2 * z.symbols - 1);
  p.reset_delay = r.below(z.sym);
  p.a_bundle_new = r.below(2) ? 0 : 2;
  for (int k = 0; k < 3; ++k) p.bad.push_back({r.below(2 * z.symbols), BadPush(r.below(5))});
  return p;
}

// Push of an EST job and its expected entry. Its rows go out once the job is active.
bool push_est(Multi& m, int t, const EstJob& job, bool must) {
  if (m.b.push(t, job.desc).slverr) {
    if (must) m.env.fail("EST push of tenant " + std::to_string(t) + " refused");
    return false;
  }
  m.b.expect_completion(t, mtr::completion_entry(job.desc.tag, mtr::ST_OK, mtr::JOB_EST, job.bank.floored),
                        "EST tenant " + std::to_string(t) + " tag " + std::to_string(job.desc.tag));
  return true;
}

// Expected packet and entry of a steady tenant's job, pushed at once.
void expect_steady(Multi& m, Stream& s) {
  m.expect(s);
  m.b.push_ok(s.tenant, s.job.desc);
}

// One run of a scenario. With_a false runs B alone.
BRecord run_scenario(Env& env, const Sizing& z, const ScenarioPlan& p, bool with_a, int& a_refusals) {
  const int A = 0, B = 1, C = 2, D = 3;
  Multi m(env);
  m.b.scored[A] = false;
  const unsigned mask = with_a ? (z.mix ? 0xFu : 0x3u) : 0x2u;
  int rsv_a = 0, rsv_b = 0;
  plain_shares(m.b.sz, z.sym, rsv_a, rsv_b);

  // Mix settings: RSV raised to pass the share check, B's rings the smallest the host page
  // takes for all four tenants, the others' rings holding a job of the steady ADMM and AUTO
  // tenants, the same in both runs
  auto tenant_settings = [&](int t) { return z.admm ? admm_tenant(m.b.sz, z, t) : mix_tenant(t); };
  std::vector<int> mix_rates, mix_rsv, own(4, 0);
  for (int t = 0; t < 4; ++t) {
    mix_rates.push_back(tenant_settings(t).rate);
    mix_rsv.push_back(tenant_settings(t).rsv);
  }
  if (z.admm) {
    own[C] = 12 * z.c_prbs;
    own[D] = 12 * z.d_prbs;
  }
  fit_shares(m.b.sz, mix_rsv, mix_rates, 0xF);
  const MixRings rings = mix_rings(m.b.sz, mix_rsv, mix_rates, 0xF, B, own);
  const AdmmMix admm_plan = admm_mix();
  auto mix_config = [&](int t, mtr::TenantCfg& c) {
    const MixTenant mt = tenant_settings(t);
    c.nprb = t == B ? z.b_prbs : t == A ? z.a_prbs : t == C ? z.c_prbs : z.d_prbs;
    c.kinds = 0xF;
    c.rsv = uint16_t(mix_rsv[size_t(t)]);
    c.rate = t == B ? p.b_rate : mt.rate;
    c.ul_deadline = uint16_t(t == A ? z.sym : 2 * z.sym);
    c.fbud = 80;
    if (z.admm) {
      c.nprb = admm_plan.prbs[t];
      c.admm_budget = admm_plan.kind[t] == mtr::KIND_AUTO ? admm_plan.budget : 0;
      c.auto_thr = 0x7FFFFFFF;
    }
    c.cmem_base = mt.cmem_base;
    c.cmem_limit = mt.cmem_limit;
    c.aing_base = c.ling_base = c.egr_base = 0;
    for (int u = 0; u < t; ++u) {
      c.aing_base += rings.entries[size_t(u)];
      c.egr_base += tenant_settings(u).egr_size;
    }
    c.ling_base = c.aing_base;
    c.aing_size = rings.entries[size_t(t)];
    c.ling_size = rings.entries[size_t(t)];
    c.egr_size = mt.egr_size;
  };
  m.bring_up(mask, z.sym, [&](int t, mtr::TenantCfg& c) {
    if (z.mix) {
      mix_config(t, c);
      return;
    }
    c.nprb = t == B ? z.b_prbs : z.a_prbs;
    c.rsv = uint16_t(t == B ? rsv_b : rsv_a);
    c.rate = t == B ? p.b_rate : kARate;
    c.ul_deadline = uint16_t(t == B ? 2 * z.sym : z.sym);
    c.fbud = 60;
    // B's partitions stay where they are with and without A.
    const int slot = t == B ? 1 : 0;
    c.cmem_base = (m.b.sz.cmem_depth() / 2) * slot;
    c.cmem_limit = (m.b.sz.cmem_depth() / 2) * (slot + 1);
    c.aing_base = 1024 * slot;
    c.aing_size = 1024;
    c.ling_base = 1024 * slot;
    c.ling_size = 1024;
    c.egr_base = 2048 * slot;
    c.egr_size = 2048;
  });
  // Every wait below has its own limit, so a stuck scenario ends and the next one runs.
  env.watchdog_cycles = ~0ull >> 2;
  ring_levels().clear_peaks();
  mtr::Rng rng_a(p.seed * 31 + 1), rng_b(p.seed * 31 + 2), rng_c(p.seed * 31 + 3), rng_d(p.seed * 31 + 4);
  const int s0 = env.slot();
  const int slots[2] = {(s0 + 1) & 0xFF, (s0 + 2) & 0xFF};
  const bool steady = z.mix && with_a;
  const int kind_a = z.admm ? admm_plan.kind[A] : int(mtr::KIND_MMSE);
  const int kind_c = z.admm ? admm_plan.kind[C] : int(mtr::KIND_MMSE);
  const int iter_a = z.admm ? z.iter : 1;
  const int iter_cd = z.admm ? z.iter : kMixIter;

  // Steady tenants of the mix: one bank for both slots, one job per symbol over the carrier
  EstJob est_c, est_d;
  std::vector<Stream> c_jobs[2], d_jobs[2];
  if (steady) {
    est_c = m.make_est(C, slots[0], z.b_layers, 0xF, 0, z.c_prbs, rng_c, kind_c);
    est_d = m.make_est(D, slots[0], z.b_layers, 0xF, 0, z.d_prbs, rng_d, mtr::KIND_ADMM);
    m.start_est(C, est_c, true);
    m.start_est(D, est_d, true);
    for (int s = 0; s < 2; ++s) {
      c_jobs[s].reserve(size_t(z.symbols));
      d_jobs[s].reserve(size_t(z.symbols));
      for (int k = 0; k < z.symbols; ++k) {
        c_jobs[s].push_back(m.make_ul(C, est_c, slots[s], k, 0, z.c_prbs, (k + s) % 4, rng_c, kind_c == mtr::KIND_MMSE ? 1 : iter_cd));
        d_jobs[s].push_back(m.make_ul(D, est_d, slots[s], k, 0, z.d_prbs, (k + s + 2) % 4, rng_d, iter_cd));
      }
    }
  }

  // Banks of slot 1
  EstJob est_b1 = m.make_est(B, slots[0], z.b_layers, 0xF, 0, z.b_prbs, rng_b);
  EstJob est_a1 = m.make_est(A, slots[0], z.a_layers, 0xF, 0, z.a_prbs, rng_a, kind_a);
  if (with_a) m.start_est(A, est_a1, false);
  m.start_est(B, est_b1, true);
  if (steady)
    m.finish_est({{B, &est_b1}, {C, &est_c}, {D, &est_d}}, 400000);
  else
    m.finish_est({{B, &est_b1}}, 200000);
  if (steady) {
    for (Stream& s : c_jobs[0]) expect_steady(m, s);
    for (Stream& s : d_jobs[0]) expect_steady(m, s);
  }

  // Jobs of slot 1
  std::vector<Stream> b_jobs[2];
  std::vector<Stream> a_jobs[2];
  for (int s = 0; s < 2; ++s) {
    b_jobs[s].reserve(size_t(z.symbols));
    a_jobs[s].reserve(size_t(z.symbols * z.a_jobs));
  }
  for (int k = 0; k < z.symbols; ++k) {
    const auto& j = p.b_jobs[0][size_t(k)];
    b_jobs[0].push_back(m.make_ul(B, est_b1, slots[0], k, j[0], j[1], j[2], rng_b));
  }
  for (Stream& s : b_jobs[0]) {
    m.track(&s);
    m.expect(s);
    m.b.push_ok(B, s.job.desc);
  }
  if (with_a) {
    m.pop_all(A);
    for (int k = 0; k < z.symbols; ++k) {
      for (int n = 0; n < z.a_jobs; ++n) {
        a_jobs[0].push_back(m.make_ul(A, est_a1, slots[0], k, 0, z.a_prbs, n % 4, rng_a, iter_a));
      }
    }
    for (size_t n = 0; n < a_jobs[0].size(); ++n) {
      mtr::Desc d = a_jobs[0][n].job.desc;
      if (int(n) == p.a_malformed) d.layers = d.layers > 1 ? d.layers - 1 : 2;
      if (m.b.push(A, d).slverr) ++a_refusals;
    }
    // Layer and bundle change from slot 1 on
    m.b.cfg[A].bundle = p.a_bundle_new;
    m.b.write_config(A);
  }

  // STIMULUS PER STROBE
  int strobe_index = -1;  // 0 at the first long symbol of slot 1
  bool a_reset_pending = false;
  uint64_t reset_at = 0;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    int s = slot == slots[0] ? 0 : slot == slots[1] ? 1 : -1;
    if (s < 0 || symbol >= z.symbols) return;
    strobe_index = s * z.symbols + symbol;
    env.note("slot " + std::to_string(s + 1) + " symbol " + std::to_string(symbol));
    m.schedule(b_jobs[s][size_t(symbol)], cycle + 24, p.b_rate / 256.0);
    if (!with_a) return;
    if (steady) {
      m.schedule(c_jobs[s][size_t(symbol)], cycle + 20, tenant_settings(C).rate / 256.0);
      m.schedule(d_jobs[s][size_t(symbol)], cycle + 22, tenant_settings(D).rate / 256.0);
    }
    const double a_rate = (z.mix ? tenant_settings(A).rate : kARate) / 256.0;
    uint64_t at = cycle + 16;
    for (int n = 0; n < z.a_jobs; ++n) {
      size_t index = size_t(symbol * z.a_jobs + n);
      if (index >= a_jobs[s].size()) break;
      const Stream& a = a_jobs[s][index];
      size_t count = s == 0 && int(index) == p.a_short_job ? size_t(p.a_short_count) : a.job.y.size();
      at = m.schedule(a, at, a_rate, count) + 2;
    }
    if (strobe_index == p.stall_from) {
      env.sink.hold_credits[A] = true;
      env.note("tenant A credits held");
    }
    if (strobe_index == p.stall_to) {
      env.sink.hold_credits[A] = false;
      env.note("tenant A credits released");
    }
    if (strobe_index == p.reset_strobe) {
      a_reset_pending = true;
      reset_at = cycle + uint64_t(p.reset_delay);
    }
  };

  // Actions of A in the main loop, where APB accesses can block.
  int bad_done = 0;
  auto a_actions = [&]() {
    if (!with_a) return;
    if (a_reset_pending && env.cycle() >= reset_at) {
      a_reset_pending = false;
      env.note("tenant A soft reset");
      env.write(kHostTenRst, 1u << A);
    }
    while (bad_done < int(p.bad.size()) && p.bad[size_t(bad_done)].first <= strobe_index) {
      mtr::Desc d = a_jobs[0][0].job.desc;
      d.tag = 0xEE;
      switch (p.bad[size_t(bad_done)].second) {
        case kBadPrb: d.nprb = 0; break;
        case kBadLayers: d.layers = 0; break;
        case kBadType: d.type = 3; break;
        case kBadWindow: d.slot = (env.slot() + 5) & 0xFF; break;
        case kBadKinds: d.kind = mtr::KIND_ZF; break;
      }
      if (!m.b.push(A, d).slverr) env.fail("malformed descriptor of tenant A accepted (seed " + std::to_string(p.seed) + ")");
      ++a_refusals;
      ++bad_done;
    }
  };
  // The EST jobs of slot 2 wait in their tenant's queue behind its UL jobs of slot 1, so their
  // rows are sent from the main loop once the job is active.
  std::vector<std::pair<int, const EstJob*>> est_waiting;
  auto send_active_est = [&]() {
    if (est_waiting.empty() || env.cycle() % 16 != 0) return;
    for (size_t k = 0; k < est_waiting.size(); ++k) {
      const int t = est_waiting[k].first;
      if ((env.read(tenant_reg(t, kStatus)) >> 10) & 1) {
        m.b.send_est(t, *est_waiting[k].second);
        est_waiting.erase(est_waiting.begin() + long(k));
        return;
      }
    }
  };
  const int fails_before = env.fail_count();
  auto run_until = [&](const std::function<bool()>& done, uint64_t max_cycles, const char* what) {
    uint64_t end = env.cycle() + max_cycles;
    while (!done() && env.fail_count() == fails_before) {
      if (env.cycle() >= end) {
        env.fail(std::string("timeout waiting for ") + what + " (seed " + std::to_string(p.seed) + ")");
        return;
      }
      a_actions();
      send_active_est();
      env.step();
      m.b.check_packets();
    }
  };

  env.advance_to(s0, kSymsPerSlot - 1);
  env.strobe_in(100);
  run_until([&] { return strobe_index == 0; }, uint64_t(2 * z.sym), "slot 1");

  // Banks and jobs of slot 2, A with its new layer count
  EstJob est_b2 = m.make_est(B, slots[1], z.b_layers, 0xF, 0, z.b_prbs, rng_b);
  EstJob est_a2 = m.make_est(A, slots[1], z.a_layers_new, z.a_mask_new, 0, z.a_prbs, rng_a, kind_a);
  if (with_a && push_est(m, A, est_a2, false)) est_waiting.push_back({A, &est_a2});
  if (push_est(m, B, est_b2, true)) est_waiting.push_back({B, &est_b2});
  for (int k = 0; k < z.symbols; ++k) {
    const auto& j = p.b_jobs[1][size_t(k)];
    b_jobs[1].push_back(m.make_ul(B, est_b2, slots[1], k, j[0], j[1], j[2], rng_b));
  }
  for (Stream& s : b_jobs[1]) m.b.push_ok(B, s.job.desc);
  if (with_a) {
    m.pop_all(A);
    for (int k = 0; k < z.symbols; ++k) {
      for (int n = 0; n < z.a_jobs; ++n) {
        a_jobs[1].push_back(m.make_ul(A, est_a2, slots[1], k, 0, z.a_prbs, (n + k) % 4, rng_a, iter_a));
      }
    }
    for (Stream& s : a_jobs[1]) {
      if (m.b.push(A, s.job.desc).slverr) ++a_refusals;
    }
  }

  // End of slot 1: B's packets and its slot 2 bank
  run_until([&] { return strobe_index >= z.symbols - 1; }, uint64_t(z.symbols + 1) * z.sym, "last symbol of slot 1");
  run_until([&] { return !m.b.packets_pending(); }, uint64_t(3 * z.sym), "tenant B packets of slot 1");
  run_until([&] { return (env.read(tenant_reg(B, kCqCount)) & 0x1F) >= m.b.completions[B].size(); }, 200000,
            "tenant B entries of slot 1");
  for (const auto& w : est_waiting) {
    if (w.first == B) env.fail("seed " + std::to_string(p.seed) + ": tenant B's EST job of slot 2 never active");
  }
  BRecord rec;
  while (!m.b.completions[B].empty()) {
    uint32_t got = env.read(tenant_reg(B, kCqHead));
    rec.entries.push_back(got);
    auto want = m.b.completions[B].front();
    m.b.completions[B].pop_front();
    if (got != want.first) {
      env.fail("seed " + std::to_string(p.seed) + " completion of " + want.second + ": got " + hex32(got) +
               ", expected " + hex32(want.first));
    }
  }
  if (with_a) m.pop_all(A);

  // Slot 2
  for (Stream& s : b_jobs[1]) {
    m.track(&s);
    m.expect(s);
  }
  if (steady) {
    for (Stream& s : c_jobs[1]) expect_steady(m, s);
    for (Stream& s : d_jobs[1]) expect_steady(m, s);
  }
  env.advance_to(slots[0], kSymsPerSlot - 1);
  env.strobe_in(100);
  run_until([&] { return strobe_index >= 2 * z.symbols - 1; }, uint64_t(z.symbols + 2) * z.sym, "last symbol of slot 2");
  run_until([&] { return !m.b.packets_pending(); }, uint64_t(3 * z.sym), "tenant B packets of slot 2");
  run_until([&] { return (env.read(tenant_reg(B, kCqCount)) & 0x1F) >= m.b.completions[B].size(); }, 200000,
            "tenant B entries of slot 2");
  while (!m.b.completions[B].empty()) {
    uint32_t got = env.read(tenant_reg(B, kCqHead));
    rec.entries.push_back(got);
    auto want = m.b.completions[B].front();
    m.b.completions[B].pop_front();
    if (got != want.first) {
      env.fail("seed " + std::to_string(p.seed) + " completion of " + want.second + ": got " + hex32(got) +
               ", expected " + hex32(want.first));
    }
  }
  env.on_strobe = nullptr;
  env.sink.hold_credits[A] = false;
  if (steady) {
    for (int t : {C, D}) {
      m.b.check_completions(t, 20000);
      check_clean(m, t);
    }
    for (size_t k = 0; k < 2 * size_t(z.symbols); ++k) {
      const Stream& s = d_jobs[k / size_t(z.symbols)][k % size_t(z.symbols)];
      const LlrPacket* pk = m.packet_of(D, size_t(s.order));
      if (pk) check_box(m, s, est_d, *pk);
      if (kind_c == mtr::KIND_MMSE) continue;
      const Stream& sc = c_jobs[k / size_t(z.symbols)][k % size_t(z.symbols)];
      const LlrPacket* pc = m.packet_of(C, size_t(sc.order));
      if (pc) check_box(m, sc, est_c, *pc);
    }
  }

  // Ring peaks of the steady ADMM and AUTO tenants against their bounds with drain turns
  if (z.admm && steady) {
    const std::vector<mtr::Desc> descs = {a_jobs[0][0].job.desc, b_jobs[0][0].job.desc, c_jobs[0][0].job.desc,
                                          d_jobs[0][0].job.desc};
    rec.ring_margin = check_drain_ring_peaks(env, m.b, rings, (1u << B) | (1u << C) | (1u << D), (1u << C) | (1u << D),
                                             descs, 0, true);
  }

  // Latency of every B batch against the model's bound
  mtr::LatencyAllowance allow;
  allow.wait = first_op_allowance(m.b, mask, B);
  allow.beat_cycles = with_a ? (z.mix ? 4 : 2) : 1;
  size_t index = 0;
  for (int s = 0; s < 2; ++s) {
    for (const Stream& j : b_jobs[s]) {
      const LlrPacket* pk = m.packet_of(B, index++);
      if (pk == nullptr) continue;
      rec.worst_margin = std::min(rec.worst_margin, m.check_latency(j, *pk, allow, "seed " + std::to_string(p.seed)));
    }
  }
  for (const LlrPacket& pk : m.b.received_log[B]) {
    std::vector<uint32_t> words;
    for (const LlrBeat& beat : pk.beats) words.insert(words.end(), beat.data, beat.data + kBeatWords);
    words.push_back(uint32_t(pk.status));
    rec.packets.push_back(words);
  }
  if (with_a) {
    std::string summary = "seed " + std::to_string(p.seed) + " tenant A: done " +
                          std::to_string(env.read(tenant_reg(A, kCntDone))) + ", aborts";
    static const char* names[] = {"", "malformed", "deadline", "overflow", "length", "partition", "reset", "not ready"};
    for (int st = 1; st < 8; ++st) {
      uint32_t n = env.read(tenant_reg(A, kCntAbort + 4 * uint32_t(st)));
      if (n) summary += std::string(" ") + names[st] + " " + std::to_string(n);
    }
    summary += ", refused " + std::to_string(env.read(tenant_reg(A, kCntRefused)));
    if (steady) {
      summary += "; steady tenants C " + std::to_string(m.b.received_log[C].size()) + " and D " +
                 std::to_string(m.b.received_log[D].size()) + " packets";
    }
    env.note(summary);
  }
  uint32_t deadline = env.read(tenant_reg(B, kCntAbort + 4 * mtr::ST_DEADLINE));
  if (deadline != 0) env.fail("seed " + std::to_string(p.seed) + ": tenant B deadline misses " + std::to_string(deadline));
  return rec;
}

void run_isolation(Env& env, const Sizing& z) {
  const int count = plusarg(env, "scenarios", 1);
  env.max_failures = 40 * count;
  int mismatches = 0;
  int ring_margin = 1 << 30;
  std::string failing;
  for (int n = 0; n < count; ++n) {
    const int fails_before = env.fail_count();
    const uint64_t seed = env.seed + uint64_t(n);
    ScenarioPlan p = plan_scenario(seed, z);
    std::string jobs;
    for (int s = 0; s < 2; ++s) {
      for (const auto& j : p.b_jobs[s]) {
        jobs += " " + std::to_string(j[0]) + "+" + std::to_string(j[1]) + "/" + std::to_string(2 * j[2] + 2);
      }
    }
    env.note("scenario seed " + std::to_string(seed) + ": B jobs (first PRB + PRBs / bits)" + jobs + ", A short job " +
             std::to_string(p.a_short_job) + " with " + std::to_string(p.a_short_count) + " vectors, malformed job " +
             std::to_string(p.a_malformed) + ", credits held strobes " + std::to_string(p.stall_from) + " to " +
             std::to_string(p.stall_to) + ", soft reset after strobe " + std::to_string(p.reset_strobe) + " + " +
             std::to_string(p.reset_delay) + ", new bundle code " + std::to_string(p.a_bundle_new));
    int refusals = 0;
    BRecord alone = run_scenario(env, z, p, false, refusals);
    BRecord shared = run_scenario(env, z, p, true, refusals);
    ring_margin = std::min(ring_margin, shared.ring_margin);
    bool same = alone.entries == shared.entries && alone.packets.size() == shared.packets.size();
    for (size_t k = 0; same && k < alone.packets.size(); ++k) same = alone.packets[k] == shared.packets[k];
    if (!same) {
      ++mismatches;
      env.fail("seed " + std::to_string(seed) + ": tenant B output differs from B alone (" +
               std::to_string(shared.packets.size()) + " packets, " + std::to_string(alone.packets.size()) + " alone)");
    }
    char buf[200];
    std::snprintf(buf, sizeof(buf),
                  "scenario seed %llu: B %zu packets, worst margin to the latency bound %d cycles (alone %d), A refusals %d",
                  (unsigned long long)seed, shared.packets.size(), shared.worst_margin, alone.worst_margin, refusals);
    env.note(buf);
    if (env.fail_count() != fails_before) failing += " " + std::to_string(seed);
  }
  env.note("MEASURE " + env.test_name + ": " + std::to_string(count) + " scenarios from seed " + std::to_string(env.seed) + ", " +
           std::to_string(mismatches) + " with B differing from B alone, failing seeds:" +
           (failing.empty() ? std::string(" none") : failing));
  if (z.admm) {
    env.note("MEASURE " + env.test_name + ": smallest margin of the steady ADMM and AUTO tenants to their ring bounds " +
             std::to_string(ring_margin) + " entries");
  }
}

void test_isolation(Env& env) { run_isolation(env, sizing()); }
void test_isolation_mix(Env& env) { run_isolation(env, mix_sizing()); }
void test_isolation_admm(Env& env) { run_isolation(env, admm_sizing()); }

// EGRESS STALL ACROSS A DEADLINE, OTHER TENANT LOADED
// Tenant B's credits are withheld from 300 cycles before the deadline of its
// first job to 300 cycles after it. The job ends OK or DEADLINE, whichever the
// stall decides, and its packet must equal the model's for the LLRs it holds.
// B's next job and every job of tenant A must match the model exactly.
void test_stall_deadline(Env& env) {
  Multi m(env);
  const int A = 0, B = 1;
  const int sym = kFullSize ? 11400 : 3000;
  const int deadline = kFullSize ? 2000 : 700;
  const int b_prbs = kFullSize ? 48 : 16;
  const int a_prbs = kFullSize ? 96 : 24;
  m.bring_up(0x3, sym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = t == B ? b_prbs : a_prbs;
    c.ul_deadline = uint16_t(t == B ? deadline : 2 * sym);
    if (t == B) c.egr_size = plusarg(env, "egr", 64);
  });
  m.b.scored[B] = false;
  const int s1 = (env.slot() + 1) & 0xFF;
  mtr::Rng rng_a(env.seed * 3 + 1), rng_b(env.seed * 3 + 2);
  const int lay = kLay;
  EstJob est_a = m.make_est(A, s1, lay, 0xF, 0, a_prbs, rng_a);
  EstJob est_b = m.make_est(B, s1, lay, 0xF, 0, b_prbs, rng_b);
  m.start_est(A, est_a, true);
  m.start_est(B, est_b, true);
  m.finish_est({{A, &est_a}, {B, &est_b}}, 200000);

  std::vector<Stream> a_jobs, b_jobs;
  for (int k = 0; k < 2; ++k) a_jobs.push_back(m.make_ul(A, est_a, s1, k, 0, a_prbs, mtr::MOD_QAM256, rng_a));
  b_jobs.push_back(m.make_ul(B, est_b, s1, 0, 0, b_prbs, mtr::MOD_QAM256, rng_b));
  b_jobs.push_back(m.make_ul(B, est_b, s1, 1, 0, b_prbs / 2, mtr::MOD_QPSK, rng_b));
  for (Stream& s : a_jobs) {
    m.track(&s);
    m.expect(s);
    m.b.push_ok(A, s.job.desc);
  }
  for (Stream& s : b_jobs) {
    m.track(&s);
    m.b.push_ok(B, s.job.desc);
  }
  uint64_t strobe0 = 0;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot != s1 || symbol > 1) return;
    if (symbol == 0) strobe0 = cycle;
    m.schedule(a_jobs[size_t(symbol)], cycle + 16, 0.39);
    m.schedule(b_jobs[size_t(symbol)], cycle + 17, 0.39);
  };
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(100);
  env.wait_until([&] { return strobe0 != 0; }, 2000, "first symbol");
  env.wait_until([&] { m.b.check_packets(); return env.cycle() >= strobe0 + deadline - 300; }, 20000, "stall start");
  env.sink.hold_credits[B] = true;
  env.note("tenant B credits held");
  env.wait_until([&] { m.b.check_packets(); return env.cycle() >= strobe0 + deadline + 300; }, 20000, "stall end");
  env.sink.hold_credits[B] = false;
  env.note("tenant B credits released");
  env.wait_until([&] { m.b.check_packets(); return m.b.received_log[B].size() >= 2 && !m.b.packets_pending(); },
                 uint64_t(4 * sym), "packets of both tenants");
  env.on_strobe = nullptr;

  // B's first packet against the model at the vector count it holds
  int status0 = -1;
  if (m.b.received_log[B].size() >= 2) {
    const LlrPacket& p = m.b.received_log[B][0];
    status0 = p.status;
    const UlJob& j = b_jobs[0].job;
    bool matched = false;
    int held = -1;
    for (size_t n = 0; n <= j.y.size() && !matched; ++n) {
      std::vector<mtr::CVec> part(j.y.begin(), j.y.begin() + long(n));
      if (status0 == mtr::ST_OK && n != j.y.size()) continue;
      mtr::UlResult r = mtr::ul_job(m.b.sz, j.desc, m.b.cfg[B], est_b.bank, part, B, status0);
      if (r.beats.size() != p.beats.size()) continue;
      bool same = true;
      for (size_t k = 0; k < r.beats.size() && same; ++k) {
        for (int w = 0; w < kBeatWords && same; ++w) same = p.beats[k].data[w] == uint32_t(r.beats[k].data.get(32 * w, 32));
        same = same && p.beats[k].last == r.beats[k].last && p.beats[k].user == r.beats[k].user;
      }
      if (same) {
        matched = true;
        held = int(n);
      }
    }
    {
      const std::vector<mtr::Beat>& full = j.expected.beats;
      size_t k = 0;
      for (; k < p.beats.size() && k < full.size(); ++k) {
        bool same = true;
        for (int w = 0; w < kBeatWords && same; ++w) same = p.beats[k].data[w] == uint32_t(full[k].data.get(32 * w, 32));
        if (!same) break;
      }
      env.note("tenant B first packet equals the model's full packet up to beat " + std::to_string(k) +
               (k < p.beats.size() ? ", received at cycle " + std::to_string(p.beats[k].cycle) : std::string()));
    }
    env.note("tenant B first job ended with status " + std::to_string(status0) + ", packet of " +
             std::to_string(p.beats.size()) + " beats, LLRs of " + std::to_string(held) + " vectors");
    if (!matched) env.fail("tenant B first packet matches the model at no vector count");
    if (status0 != mtr::ST_OK && status0 != mtr::ST_DEADLINE) env.fail("tenant B first job status " + std::to_string(status0));
    const UlJob& j1 = b_jobs[1].job;
    const LlrPacket& p1 = m.b.received_log[B][1];
    bool same = p1.beats.size() == j1.expected.beats.size();
    for (size_t k = 0; same && k < p1.beats.size(); ++k) {
      for (int w = 0; w < kBeatWords && same; ++w) same = p1.beats[k].data[w] == uint32_t(j1.expected.beats[k].data.get(32 * w, 32));
    }
    if (!same) env.fail("tenant B second packet differs from the model");
  }
  m.b.expect_completion(B, mtr::completion_entry(b_jobs[0].job.desc.tag, status0 < 0 ? 0 : status0, mtr::JOB_UL, 0),
                        "tenant B first job");
  m.b.expect_completion(B, b_jobs[1].job.expected.completion, "tenant B second job");
  m.b.check_completions(B, 20000);
  m.b.check_completions(A, 20000);
}

// Words of every packet of a tenant, the status or beat sideband last.
std::vector<std::vector<uint32_t>> llr_words(const Multi& m, int t) {
  std::vector<std::vector<uint32_t>> out;
  for (const LlrPacket& p : m.b.received_log[t]) {
    std::vector<uint32_t> words;
    for (const LlrBeat& beat : p.beats) words.insert(words.end(), beat.data, beat.data + kBeatWords);
    words.push_back(uint32_t(p.status));
    out.push_back(words);
  }
  return out;
}

std::vector<std::vector<uint32_t>> dl_words(const Multi& m, int t) {
  std::vector<std::vector<uint32_t>> out;
  for (const DlRxPacket& p : m.b.dl_log[t]) {
    std::vector<uint32_t> words;
    for (const DlRxBeat& beat : p.beats) {
      words.insert(words.end(), beat.ant, beat.ant + kAnt);
      words.push_back(uint32_t(beat.user) | (uint32_t(beat.last) << 16));
    }
    out.push_back(words);
  }
  return out;
}

// ZF DL TENANT BESIDE A DRAINING MMSE BACKLOG
// Tenant B (1) is a 100 MHz DL-only ZF carrier at RSV 4,600 whose layer
// vectors arrive at its peak rate, one DL job over the carrier per symbol.
// Tenant A (0) is a 100 MHz MMSE carrier at the rest of the symbol. A's
// consumer holds its credits until about 1,000 of A's vectors wait in its
// ring, and then lets them go, so A's backlog drains while B streams. llr_m
// and dl_ant_m TREADY are low on a random 10% of cycles. B's rings are the
// smallest the host page takes. B runs alone and beside A on the same data,
// and its DL packets must match the model and each other, with no drop or
// abort and its layer-ring peak within its bound.
struct ZfRun {
  std::vector<std::vector<uint32_t>> dl;
  std::vector<uint32_t> entries;
};

ZfRun run_zf_beside(Env& env, bool with_a) {
  const int A = 0, B = 1;
  Multi m(env);
  m.b.scored[A] = false;
  const int sym = 11400;
  const int symbols = std::min(13, plusarg(env, "symbols", 3));
  const int prbs = kFullSize ? 273 : 64;
  const int backlog = 1000;
  const std::vector<int> rates = {100, 100};
  std::vector<int> rsv = {sym - 4600, 4600};
  fit_shares(m.b.sz, rsv, rates, 0x3);
  const MixRings rings = mix_rings(m.b.sz, rsv, rates, 0x3, B, {backlog + 400, 0});
  const unsigned mask = with_a ? 0x3u : 0x2u;
  m.bring_up(mask, sym, [&](int t, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 29;
    c.dl_lead = 0;
    c.nprb = prbs;
    c.rsv = uint16_t(rsv[size_t(t)]);
    c.rate = rates[size_t(t)];
    c.ul_deadline = uint16_t(2 * sym);
    c.cmem_base = m.b.sz.cmem_depth() / 2 * t;
    c.cmem_limit = m.b.sz.cmem_depth() / 2 * (t + 1);
    c.aing_base = c.ling_base = t == A ? 0 : rings.entries[A];
    c.aing_size = c.ling_size = rings.entries[size_t(t)];
    c.egr_base = t == A ? 0 : 256;
    c.egr_size = t == A ? 256 : 64;
  });
  env.note("RSV " + std::to_string(rsv[A]) + " and " + std::to_string(rsv[B]) + ", rings " +
           std::to_string(rings.entries[A]) + " and " + std::to_string(rings.entries[B]));
  env.watchdog_cycles = 100000;
  env.dl.stall_prob = 0.10;
  env.sink.stall_prob = 0.10;
  const int s1 = (env.slot() + 1) & 0xFF;
  mtr::Rng rng_a(env.seed * 41 + 1), rng_b(env.seed * 41 + 2);
  EstJob est_a = m.make_est(A, s1, kLay, 0xF, 0, prbs, rng_a);
  EstJob est_b = m.make_est(B, s1, kLay, 0xF, 0, prbs, rng_b, mtr::KIND_ZF);
  if (with_a) m.start_est(A, est_a, true);
  m.start_est(B, est_b, true);
  if (with_a)
    m.finish_est({{A, &est_a}, {B, &est_b}}, 400000);
  else
    m.finish_est({{B, &est_b}}, 400000);

  std::vector<Stream> ul;
  std::vector<DlStream> dl;
  ul.reserve(size_t(symbols));
  dl.reserve(size_t(symbols));
  Cues cues;
  for (int k = 0; k < symbols; ++k) {
    dl.push_back(make_dl(m, B, est_b, s1, k, 0, prbs, kLay, rng_b));
    const auto at = previous_symbol(s1, k);
    cues.dl(dl.back(), at.first, at.second, 64, rates[B] / 256.0);
    if (!with_a) continue;
    ul.push_back(m.make_ul(A, est_a, s1, k, 0, prbs, mtr::MOD_QAM256, rng_a));
    cues.ul(ul.back(), s1, k, 16, rates[A] / 256.0);
  }
  for (DlStream& s : dl) expect_and_push(m, s);
  for (Stream& s : ul) {
    m.track(&s);
    m.b.push_ok(A, s.job.desc);
  }
  cues.arm(m);
  ring_levels().clear_peaks();
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 2);
  env.strobe_in(200);

  // A's credits are held from its first strobe until its backlog is reached.
  bool held = false, released = !with_a;
  uint64_t hold_cycles = 0;
  const uint64_t end = env.cycle() + uint64_t(symbols + 4) * sym;
  while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
    if (!held && !released && env.slot() == s1) {
      env.sink.hold_credits[A] = true;
      held = true;
      hold_cycles = env.cycle();
    }
    if (held && !released && ring_levels().level[A][0] >= backlog) {
      env.sink.hold_credits[A] = false;
      released = true;
      env.note("tenant A credits released after " + std::to_string(env.cycle() - hold_cycles) + " cycles, ring level " +
               std::to_string(ring_levels().level[A][0]));
    }
    env.step();
    m.b.check_packets();
  }
  m.b.drain(2000);
  env.sink.hold_credits[A] = false;
  if (!released) env.fail("tenant A's ring never reached a backlog of " + std::to_string(backlog));

  // A's backlog must drain: a packet of every job of A, whatever its status.
  if (with_a) {
    env.wait_until([&] {
      m.b.check_packets();
      return m.b.received_log[A].size() >= size_t(symbols);
    }, uint64_t(4) * sym, "tenant A's packets");
    std::string statuses;
    for (const LlrPacket& p : m.b.received_log[A]) statuses += " " + std::to_string(p.status);
    env.note("tenant A packet statuses:" + statuses);
  }
  env.on_strobe = nullptr;
  m.b.check_completions(B, 20000);
  check_clean(m, B);

  ZfRun out;
  out.dl = dl_words(m, B);
  const std::string tag = with_a ? " beside A" : " alone";
  report_ring_peaks(env, m.b.sz, rings, rates, 1u << B, 1u << B, 1);
  if (with_a) {
    report_ring_peaks(env, m.b.sz, rings, rates, 1u << A, 0, 0);
    if (ring_levels().peak[A][0] < backlog) env.fail("tenant A's antenna ring peak below the backlog of the test");
    env.note(fmt("MEASURE dl_zf_beside_mmse tenant A: %.0f packets, OVERFLOW %.0f, DEADLINE %.0f",
                 double(m.b.received_log[A].size()), double(env.read(tenant_reg(A, kCntAbort + 4 * mtr::ST_OVERFLOW))),
                 double(env.read(tenant_reg(A, kCntAbort + 4 * mtr::ST_DEADLINE)))));
  }
  env.note("tenant B" + tag + ": " + std::to_string(out.dl.size()) + " DL packets");
  return out;
}

void test_dl_zf_beside_mmse(Env& env) {
  const ZfRun alone = run_zf_beside(env, false);
  const ZfRun both = run_zf_beside(env, true);
  if (alone.dl.empty()) env.fail("tenant B alone sent no DL packet");
  if (both.dl != alone.dl) {
    env.fail("tenant B's DL packets beside A differ from B alone (" + std::to_string(both.dl.size()) + " packets, " +
             std::to_string(alone.dl.size()) + " alone)");
  }
}

// EGRESS SHARE BESIDE A SLOW CONSUMER
// Two 100 MHz MMSE carriers at 16 layers and 256-QAM arrive at their peak
// rate. Tenant A's consumer returns a credit at most every kSlowCredit
// cycles, so A's egress partition fills, then its ring, and its jobs end as
// they may. Tenant B's consumer keeps up, with llr_m TREADY low on 10% of
// cycles. Both egress partitions follow the egress rule. B runs alone and
// beside A on the same data: its packets and entries must match the model and
// each other, with no drop or abort.
const int kSlowCredit = 8;

struct EgressRun {
  std::vector<std::vector<uint32_t>> llr;
  std::vector<int> latency;
};

EgressRun run_egress(Env& env, bool with_a) {
  const int A = 0, B = 1;
  Multi m(env);
  m.b.scored[A] = false;
  const int sym = 11400;
  const int symbols = std::min(14, plusarg(env, "symbols", 3));
  const int prbs = kFullSize ? 273 : 64;
  const std::vector<int> rates = {100, 100};
  std::vector<int> rsv = {sym / 2, sym / 2};
  fit_shares(m.b.sz, rsv, rates, 0x3);
  const MixRings rings = mix_rings(m.b.sz, rsv, rates, 0x3, -1);
  const double beats = double(kLay * 8 * 6) / (32.0 * kLay);
  const int egress[2] = {egress_rule(m.b.sz, rsv, rates, 0x3, A, beats, 12 * prbs),
                         egress_rule(m.b.sz, rsv, rates, 0x3, B, beats, 12 * prbs)};
  const unsigned mask = with_a ? 0x3u : 0x2u;
  m.bring_up(mask, sym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = prbs;
    c.rsv = uint16_t(rsv[size_t(t)]);
    c.rate = rates[size_t(t)];
    c.ul_deadline = uint16_t(2 * sym);
    c.cmem_base = m.b.sz.cmem_depth() / 2 * t;
    c.cmem_limit = m.b.sz.cmem_depth() / 2 * (t + 1);
    c.aing_base = c.ling_base = t == A ? 0 : rings.entries[A];
    c.aing_size = c.ling_size = rings.entries[size_t(t)];
    c.egr_base = t == A ? 0 : egress[A];
    c.egr_size = egress[t];
  });
  env.note("egress partitions " + std::to_string(egress[A]) + " and " + std::to_string(egress[B]) + " beats, rings " +
           std::to_string(rings.entries[A]) + " and " + std::to_string(rings.entries[B]));
  env.watchdog_cycles = 100000;
  env.sink.stall_prob = 0.10;
  env.sink.credit_period[A] = with_a ? kSlowCredit : 1;
  const int s1 = (env.slot() + 1) & 0xFF;
  mtr::Rng rng_a(env.seed * 43 + 1), rng_b(env.seed * 43 + 2);
  EstJob est_a = m.make_est(A, s1, kLay, 0xF, 0, prbs, rng_a);
  EstJob est_b = m.make_est(B, s1, kLay, 0xF, 0, prbs, rng_b);
  if (with_a) m.start_est(A, est_a, true);
  m.start_est(B, est_b, true);
  if (with_a)
    m.finish_est({{A, &est_a}, {B, &est_b}}, 400000);
  else
    m.finish_est({{B, &est_b}}, 400000);

  std::vector<Stream> b_jobs, a_jobs;
  b_jobs.reserve(size_t(symbols));
  a_jobs.reserve(size_t(symbols));
  Cues cues;
  for (int k = 0; k < symbols; ++k) {
    b_jobs.push_back(m.make_ul(B, est_b, s1, k, 0, prbs, mtr::MOD_QAM256, rng_b));
    cues.ul(b_jobs.back(), s1, k, 17, rates[B] / 256.0);
    if (!with_a) continue;
    a_jobs.push_back(m.make_ul(A, est_a, s1, k, 0, prbs, mtr::MOD_QAM256, rng_a));
    cues.ul(a_jobs.back(), s1, k, 16, rates[A] / 256.0);
  }
  for (Stream& s : b_jobs) expect_and_push(m, s);
  for (Stream& s : a_jobs) {
    m.track(&s);
    m.b.push_ok(A, s.job.desc);
  }
  cues.arm(m);
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  run_to_end(m, uint64_t(symbols + 3) * sym);
  env.on_strobe = nullptr;
  env.sink.credit_period[A] = 1;
  m.b.check_completions(B, 20000);
  check_clean(m, B);

  EgressRun out;
  out.llr = llr_words(m, B);
  const std::string tag = with_a ? "beside the slow consumer" : "alone";
  for (int k = 0; k < symbols; ++k) {
    const LlrPacket* p = m.packet_of(B, size_t(k));
    const Stream& s = b_jobs[size_t(k)];
    if (p == nullptr || s.accepted.empty()) continue;
    out.latency.push_back(int(p->last_cycle - s.accepted.front()));
    env.note("MEASURE egress_share tenant B " + tag + fmt(" symbol %.0f: last LLR %.0f cycles after the first subcarrier", k,
                                                              double(out.latency.back())));
  }
  if (with_a) {
    env.note(fmt("MEASURE egress_share tenant A: %.0f packets, OVERFLOW %.0f, DEADLINE %.0f, llr_m beats %.0f",
                 double(m.b.received_log[A].size()), double(env.read(tenant_reg(A, kCntAbort + 4 * mtr::ST_OVERFLOW))),
                 double(env.read(tenant_reg(A, kCntAbort + 4 * mtr::ST_DEADLINE))), double(env.sink.beats)));
  }
  return out;
}

void test_egress_share(Env& env) {
  const EgressRun alone = run_egress(env, false);
  const EgressRun both = run_egress(env, true);
  if (alone.llr.empty()) env.fail("tenant B alone sent no packet");
  if (both.llr != alone.llr) {
    env.fail("tenant B's packets beside the slow consumer differ from B alone (" + std::to_string(both.llr.size()) +
             " packets, " + std::to_string(alone.llr.size()) + " alone)");
  }
}

}  // namespace

const std::vector<TestCase>& multi_tests() {
  static const std::vector<TestCase> tests = {
      {"throughput2", test_throughput2},
      {"throughput2_burst", test_throughput2_burst},
      {"isolation", test_isolation},
      {"isolation_mix", test_isolation_mix},
      {"isolation_admm", test_isolation_admm},
      {"stall_deadline", test_stall_deadline},
      {"dl_zf_beside_mmse", test_dl_zf_beside_mmse},
      {"egress_share", test_egress_share},
  };
  return tests;
}

}  // namespace tb
