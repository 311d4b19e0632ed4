#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "tb_multi.h"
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

// Waits for the EST jobs of a set of tenants and checks their entries.
void finish_est(Multi& m, const std::vector<std::pair<int, EstJob*>>& jobs, uint64_t max_cycles) {
  for (auto& j : jobs) {
    m.b.expect_completion(j.first, mtr::completion_entry(j.second->desc.tag, mtr::ST_OK, mtr::JOB_EST,
                                                         j.second->bank.floored),
                          "EST tenant " + std::to_string(j.first));
  }
  for (auto& j : jobs) m.b.check_completions(j.first, max_cycles);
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
  for (int t = 0; t < 2; ++t) est.push_back(m.make_est(t, s1, 16, 0xF, 0, 273, rng[t]));
  for (int t = 0; t < 2; ++t) m.b.push_ok(t, est[t].desc);
  for (int t = 0; t < 2; ++t) m.b.send_est(t, est[t]);
  finish_est(m, {{0, &est[0]}, {1, &est[1]}}, 200000);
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

}  // namespace

const std::vector<TestCase>& multi_tests() {
  static const std::vector<TestCase> tests = {
      {"throughput2", test_throughput2},
      {"throughput2_burst", test_throughput2_burst},
  };
  return tests;
}

}  // namespace tb
