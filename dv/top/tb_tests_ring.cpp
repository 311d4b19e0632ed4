#include <algorithm>
#include <cmath>
#include <cstdio>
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

// HOST PAGE WRITE
// Writes the host page of every tenant of mask (all disabled), then TEN_EN. The model's host check
// decides the outcome, and a refused enable must leave TEN_EN at zero, raise HOST_IRQ_STATUS bit 1
// and log one EL_CONFIG entry. An enable that is wrongly accepted is withdrawn, so the test can go on.
bool write_and_enable(Multi& m, unsigned mask, int sym, const std::string& what) {
  Env& env = m.env;
  for (int t = 0; t < kTen; ++t) {
    if ((mask >> t) & 1) m.b.setup_host(t);
  }
  const mtr::HostVerdict verdict = mtr::host_check(m.b.sz, host_tenants(m.b, mask), sym);
  env.note(what + ": the model's host check " + (verdict.ok ? std::string("accepts") : "refuses, " + verdict.why));
  env.write(kHostIrqStatus, 0x3);
  const ApbResult r = env.apb(true, kHostTenEn, mask);
  const uint32_t enabled = env.read(kHostTenEn);
  if (verdict.ok) {
    if (r.slverr || enabled != mask) {
      for (uint32_t e : m.b.read_host_error_log()) env.note("host error log " + hex32(e));
      env.fail(what + ": TEN_EN " + hex32(enabled) + (r.slverr ? " with pslverr" : "") + ", the model accepts the write");
    }
    return enabled == mask;
  }
  if (!r.slverr || enabled != 0) {
    env.fail(what + ": TEN_EN " + hex32(enabled) + (r.slverr ? "" : " without pslverr") + ", the model refuses the write");
    if (enabled != 0) env.write(kHostTenEn, 0);
  } else {
    if (!((env.read(kHostIrqStatus) >> 1) & 1)) env.fail(what + ": HOST_IRQ_STATUS bit 1 not set by the refusal");
    const std::vector<uint32_t> log = m.b.read_host_error_log();
    if (log.size() != 1 || ((log[0] >> 8) & 0xFF) != mask) env.fail(what + ": the refusal did not log one entry tagged with the mask");
  }
  env.write(kHostIrqStatus, 0x3);
  return false;
}

// ARRIVALS WITH BURSTS
// Vector k of a tenant's symbol arrives no earlier than k / r after the first. Each group of 48
// comes either at that rate or whole at the time of its first vector, so no window holds more than
// r L + 48 of them.
std::vector<uint64_t> bursty_cycles(uint64_t start, double rate, size_t first, size_t count, mtr::Rng& rng) {
  std::vector<uint64_t> cycles;
  bool burst = false;
  for (size_t k = first; k < first + count; ++k) {
    if (k % 48 == 0) burst = rng.below(2) == 0;
    const size_t from = burst ? k - k % 48 : k;
    cycles.push_back(start + uint64_t(double(from) / rate));
  }
  return cycles;
}

// SHORT QUANTA AT SHIFTED ROUND ENDS
// Full 50 + 40 + 30 + 20 MHz MMSE carriers (133, 106, 78 and 51 PRBs) at RSV 1,632, 1,312, 992 and
// 736. The last three quanta are below the batch charge of 48, so round ends with a shift above zero
// come whenever the 50 MHz tenant does not request. The 20 MHz quantum (23) is short, below
// BATCH_HOLD / 2, and passes the share check only at twice its rate. Every tenant pushes UL jobs at
// 256-QAM for one whole symbol of its carrier in every symbol, with its vectors at its RATE in bursts
// of up to a batch. Every ring is at the smallest size the host page accepts, and llr_m TREADY is low
// on a random 10% of cycles. The layout build holds a bank of 32 PRBs or fewer per tenant in cmem,
// so there a symbol of a carrier is pushed as several jobs on the same bank.
void test_arb_shift_ring(Env& env) {
  Multi m(env);
  const mtr::Sizes& sz = m.b.sz;
  const int sym = 11400;
  const unsigned all = 0xF;
  const int short_tenant = 3;
  const std::vector<int> rates = {50, 40, 30, 20};
  const std::vector<int> rsv = {1632, 1312, 992, 736};
  const int carrier_prbs[4] = {133, 106, 78, 51};
  const int bank_prbs[4] = {kFullSize ? 133 : 32, kFullSize ? 106 : 28, kFullSize ? 78 : 24, kFullSize ? 51 : 16};
  const int cmem[5] = {0, kFullSize ? 2048 : 72, kFullSize ? 4096 : 136, kFullSize ? 6144 : 192, sz.cmem_depth()};

  // Jobs of one symbol of a carrier, whole banks and then the rest.
  std::vector<int> symbol_jobs[4];
  int most_jobs = 0;
  for (int t = 0; t < kTen; ++t) {
    for (int prb = 0; prb < carrier_prbs[t]; prb += bank_prbs[t]) {
      symbol_jobs[t].push_back(std::min(bank_prbs[t], carrier_prbs[t] - prb));
    }
    most_jobs = std::max(most_jobs, int(symbol_jobs[t].size()));
  }
  // Every job is pushed before the first strobe, into a descriptor queue of 16.
  const int symbols = std::min({kSymsPerSlot, 16 / most_jobs, env.plusarg("symbols", 3)});

  // SHARES, RINGS AND EGRESS FROM THE MODEL
  MixRings rings;
  int sum_q = 0;
  for (int t = 0; t < kTen; ++t) {
    rings.quanta.push_back(mtr::turn_quantum(rsv[size_t(t)]));
    sum_q += rings.quanta.back();
  }
  for (int t = 0; t < kTen; ++t) {
    const int q = rings.quanta[size_t(t)];
    if (t > 0 && q >= mtr::batch_hold(sz)) env.fatal(say("tenant %d: quantum %d covers its batch charge", t, q));
    rings.need.push_back(mtr::ring_need(sz, rates[size_t(t)], q, sum_q, kTen));
    rings.entries.push_back(rings.need.back());
  }
  if (mtr::share_factor(sz, rings.quanta[short_tenant]) != 2) env.fatal("the 20 MHz quantum is not short");
  if (rings.total() > sz.aing_depth()) env.fatal(say("the rings need %d vectors, more than %d", rings.total(), sz.aing_depth()));
  int egress[4] = {};
  int egress_total = 0;
  for (int t = 0; t < kTen; ++t) {
    egress[t] = egress_rule(sz, rsv, rates, all, size_t(t), 1.5, 12 * carrier_prbs[t]);
    egress_total += egress[t];
  }
  if (egress_total > sz.egr_depth()) env.fatal(say("the egress rule asks for %d beats, more than %d", egress_total, sz.egr_depth()));
  env.note(say("quanta %d, %d, %d, %d (SQ %d); rings %d, %d, %d, %d (%d in all); egress %d, %d, %d, %d; jobs a symbol "
               "%d, %d, %d, %d; %d symbols",
               rings.quanta[0], rings.quanta[1], rings.quanta[2], rings.quanta[3], sum_q, rings.entries[0],
               rings.entries[1], rings.entries[2], rings.entries[3], rings.total(), egress[0], egress[1], egress[2],
               egress[3], int(symbol_jobs[0].size()), int(symbol_jobs[1].size()), int(symbol_jobs[2].size()),
               int(symbol_jobs[3].size()), symbols));

  // BRING-UP
  m.tenants = all;
  env.watchdog_cycles = 60000;
  m.b.reset();
  for (int t = 0; t < kTen; ++t) {
    env.sink.packets[t].clear();
    env.sink.hold_credits[t] = false;
  }
  m.b.start_strobes(sym);
  env.set_symbol_cycles(400);
  int ring_base = 0, egress_base = 0;
  m.configure(all, sym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = bank_prbs[t];
    c.rsv = uint16_t(rsv[size_t(t)]);
    c.rate = rates[size_t(t)];
    c.ul_deadline = uint16_t(2 * sym);
    c.cmem_base = cmem[t];
    c.cmem_limit = cmem[t + 1];
    c.aing_base = ring_base;
    c.aing_size = rings.entries[size_t(t)];
    c.ling_base = ring_base;
    c.ling_size = rings.entries[size_t(t)];
    ring_base += rings.entries[size_t(t)];
    c.egr_base = egress_base;
    c.egr_size = egress[t];
    egress_base += egress[t];
  });

  // HOST PAGE
  // The short quantum at a rate that only the single share check passes, 2 x 21 x 146 > 256 x 23,
  // with rings that the ring check takes at that rate.
  {
    mtr::TenantCfg& c = m.b.cfg[short_tenant];
    c.rate = 21;
    if (c.rate * sum_q > 256 * rings.quanta[short_tenant]) env.fatal("RATE 21 fails the single share check");
    c.aing_size = c.ling_size = mtr::ring_need(sz, c.rate, rings.quanta[short_tenant], sum_q, kTen);
    const mtr::HostVerdict v = mtr::host_check(sz, host_tenants(m.b, all), sym);
    if (v.ok || v.why.find("share") == std::string::npos) env.fatal("the RATE 21 step is not refused by the share check alone");
    write_and_enable(m, all, sym, "short quantum at RATE 21");
    c.rate = rates[short_tenant];
    c.aing_size = c.ling_size = rings.entries[short_tenant];
  }

  // One antenna ring entry short of the ring check.
  m.b.cfg[0].aing_size -= 1;
  write_and_enable(m, all, sym, "tenant 0 antenna ring one entry short");
  m.b.cfg[0].aing_size += 1;

  if (!write_and_enable(m, all, sym, "the test's configuration")) env.fatal("the host page refuses the test's configuration");
  for (int t = 0; t < kTen; ++t) {
    const mtr::TenantCfg& c = m.b.cfg[t];
    const uint32_t got[4] = {env.read(host_tenant_reg(t, kHostRsv)), env.read(host_tenant_reg(t, kHostRate)),
                             env.read(host_tenant_reg(t, kHostAingSize)), env.read(host_tenant_reg(t, kHostLingSize))};
    const uint32_t want[4] = {c.rsv, uint32_t(c.rate), uint32_t(c.aing_size), uint32_t(c.ling_size)};
    for (int k = 0; k < 4; ++k) {
      if (got[k] != want[k]) env.fail(say("tenant %d: host register %d reads 0x%x, written 0x%x", t, k, got[k], want[k]));
    }
  }
  env.note(say("host page accepts RSV %d, %d, %d, %d at RATE %d, %d, %d, %d", rsv[0], rsv[1], rsv[2], rsv[3], rates[0],
               rates[1], rates[2], rates[3]));
  for (int t = 0; t < kTen - 1; ++t) m.b.write_config(t);
  m.b.commit_and_wait(kTen - 1);
  env.set_symbol_cycles(sym);
  env.strobe_in(sym);
  env.watchdog_cycles = 100000;

  // BANKS
  const int s1 = (env.slot() + 1) & 0xFF;
  std::vector<mtr::Rng> rng;
  for (int t = 0; t < kTen; ++t) rng.emplace_back(env.seed * 15485863ull + uint64_t(t));
  std::vector<EstJob> est;
  for (int t = 0; t < kTen; ++t) est.push_back(m.make_est(t, s1, kLay, 0xF, 0, bank_prbs[t], rng[size_t(t)]));
  for (int t = 0; t < kTen; ++t) m.start_est(t, est[size_t(t)], true);
  std::vector<std::pair<int, EstJob*>> done;
  for (int t = 0; t < kTen; ++t) done.push_back({t, &est[size_t(t)]});
  m.finish_est(done, 400000);
  env.note("banks ready");

  // ONE SYMBOL OF EACH CARRIER
  // The model prices every symbol within the tenant's reservation, so every push must be admitted.
  std::vector<Stream> jobs;
  std::vector<size_t> first_job;
  std::vector<mtr::OwnLoad> own(kTen);
  for (int k = 0; k < symbols; ++k) {
    for (int t = 0; t < kTen; ++t) {
      first_job.push_back(jobs.size());
      int cost = 0;
      for (int prbs : symbol_jobs[t]) {
        jobs.push_back(m.make_ul(t, est[size_t(t)], s1, k, 0, prbs, mtr::MOD_QAM256, rng[size_t(t)]));
        cost += int(mtr::job_cost(sz, jobs.back().job.desc, m.b.cfg[t]));
      }
      if (cost > rsv[size_t(t)]) env.fatal(say("tenant %d: a symbol of its carrier costs %d, above RSV %d", t, cost, rsv[size_t(t)]));
      if (k == 0) {
        mtr::Desc whole = jobs.back().job.desc;
        whole.nprb = carrier_prbs[t];
        own[size_t(t)] = mtr::own_load(sz, whole, m.b.cfg[t]);
        env.note(say("tenant %d: %d PRBs a symbol (jobs %d), %d array cycles of RSV %d", t, carrier_prbs[t],
                     int(symbol_jobs[t].size()), cost, rsv[size_t(t)]));
      }
    }
  }
  for (Stream& s : jobs) {
    m.expect(s);
    m.b.push_ok(s.tenant, s.job.desc);
  }

  // ARRIVALS
  mtr::Rng burst_rng(env.seed * 7919ull + 3);
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot != s1 || symbol >= symbols) return;
    for (int t = 0; t < kTen; ++t) {
      const double rate = rates[size_t(t)] / 256.0;
      size_t first = 0;
      for (size_t j = 0; j < symbol_jobs[t].size(); ++j) {
        const Stream& s = jobs[first_job[size_t(symbol * kTen + t)] + j];
        m.schedule_at(s, bursty_cycles(cycle + 16 + uint64_t(t), rate, first, s.job.y.size(), burst_rng));
        first += s.job.y.size();
      }
    }
  };
  env.sink.stall_prob = 0.10;
  ring_levels().clear_peaks();
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  run_to_end(m, uint64_t(symbols + 3) * sym);
  env.on_strobe = nullptr;

  // RESULTS
  for (int t = 0; t < kTen; ++t) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
    const size_t want = size_t(symbols) * symbol_jobs[t].size();
    if (m.b.received_log[t].size() != want)
      env.fail(say("tenant %d: %d packets, %d expected", t, int(m.b.received_log[t].size()), int(want)));
  }
  env.note(say("MEASURE arb_shift_ring: %d symbols, %llu packets and %llu LLRs checked", symbols,
               (unsigned long long)m.b.packets_checked, (unsigned long long)m.b.llrs_checked));
  report_ring_peaks(env, sz, rings, rates, all, all, 0, own);
}

}  // namespace

const std::vector<TestCase>& ring_tests() {
  static const std::vector<TestCase> tests = {
      {"arb_shift_ring", test_arb_shift_ring},
  };
  return tests;
}

}  // namespace tb
