#include <algorithm>
#include <cstdio>
#include <string>

#include "tb_flow.h"
#include "tb_plan.h"
#include "tb_tests.h"

namespace tb {

namespace {

std::string fmt2(const char* f, int a, int b = 0) {
  char buf[200];
  std::snprintf(buf, sizeof(buf), f, a, b);
  return buf;
}

// LATE PUSH REFUSAL AND THE EST GROUP BUDGET
// An EST push that passes the budget check and is then refused for a full
// queue or a full completion queue must charge nothing. After each refusal a
// push that fits only into an uncharged budget must be admitted, and one more
// group must then be refused with VE_FBUDGET.
void test_late_refusal(Env& env) {
  Flow f(env);
  mtr::AdmitState model;
  env.on_strobe = [&](int, int symbol, uint64_t) { model.strobe(symbol == 0); };
  const int budget = 4;
  f.bring_up(32, mtr::BUN_4, [&](mtr::TenantCfg& c) { c.fbud = budget; });
  const int t = f.t;

  // Stay inside one symbol away from the end of the slot, so the window and
  // the EST deadlines do not move while the pushes run.
  env.advance_to((env.slot() + 1) & 0xFF, 2);
  env.strobe_in(100000);
  const int s = env.slot();
  std::vector<mtr::Desc> admitted;
  int refused = 0;

  auto desc = [&](int type, int slot, int nprb) {
    mtr::Desc d;
    d.type = type;
    d.tag = f.next_tag++ & 0xFF;
    d.slot = slot & 0xFF;
    d.sym = type == mtr::JOB_EST ? 0 : 5;
    d.prb0 = 0;
    d.nprb = nprb;
    d.mask = 0xF;
    d.layers = std::min(4, kLay);
    d.kind = mtr::KIND_MMSE;
    d.mod = mtr::MOD_QPSK;
    return d;
  };
  auto push = [&](const mtr::Desc& d, int want, const std::string& what) {
    const int model_code = mtr::validate_push(f.b.sz, d, f.b.cfg[t], f.b.host, model);
    if (model_code != want) env.fail(what + ": the model gives code " + std::to_string(model_code) + ", the test expects " + std::to_string(want));
    ApbResult r = f.b.push(t, d);
    if (r.slverr != (model_code != mtr::VE_NONE)) {
      env.fail(what + ": push " + (r.slverr ? "refused" : "admitted") + ", the model gives code " +
               std::to_string(model_code));
    }
    if (r.slverr) {
      ++refused;
      std::vector<uint32_t> log = f.b.read_error_log(t);
      const uint32_t entry = mtr::error_entry(kElPush, model_code, d.tag, d.type & 3);
      if (log.size() != 1 || log[0] != entry) {
        env.fail(what + ": error log " + (log.empty() ? std::string("empty") : hex32(log[0])) + ", expected " +
                 hex32(entry));
      }
    } else {
      admitted.push_back(d);
    }
  };
  auto reset_and_pop = [&](const std::string& what) {
    env.write(kHostTenRst, 1u << t);
    env.wait_until([&] { return (env.read(kHostTenRst) & (1u << t)) == 0; }, 100, "end of the soft reset");
    for (const mtr::Desc& a : admitted) {
      f.b.expect_completion(t, mtr::completion_entry(a.tag, mtr::ST_RESET, a.type, 0),
                            "tag " + std::to_string(a.tag) + " " + what);
    }
    f.wait_cq(unsigned(admitted.size()), 20000);
    f.b.check_completions(t, 1000);
    f.b.read_error_log(t);
    admitted.clear();
    model.queued = 0;
    model.unpopped = 0;
  };
  const int group_prbs = 4;

  // QUEUE FULL: 16 UL jobs wait for the bind instant of slot s + 2
  for (int k = 0; k < 16; ++k) push(desc(mtr::JOB_UL, s + 2, 1), mtr::VE_NONE, "queued UL job " + std::to_string(k));
  push(desc(mtr::JOB_EST, s + 1, budget * group_prbs), mtr::VE_QFULL, "EST of a whole budget, queue full");
  reset_and_pop("at the first soft reset");
  push(desc(mtr::JOB_EST, s + 1, budget * group_prbs), mtr::VE_NONE, "EST of a whole budget after VE_QFULL");
  push(desc(mtr::JOB_EST, s + 1, group_prbs), mtr::VE_FBUDGET, "one group past the budget");

  // NO COMPLETION ROOM: the EST job above is active and 15 UL jobs wait behind it
  env.wait_until([&] { return (f.status() >> 10) & 1; }, 2000, "EST job active");
  model.queued = 0;
  for (int k = 0; k < 15; ++k) push(desc(mtr::JOB_UL, s + 2, 1), mtr::VE_NONE, "UL job " + std::to_string(k) + " behind the EST job");
  push(desc(mtr::JOB_EST, s + 2, budget * group_prbs), mtr::VE_CQ_ROOM, "EST of a whole budget, completion queue full");
  reset_and_pop("at the second soft reset");
  push(desc(mtr::JOB_EST, s + 2, budget * group_prbs), mtr::VE_NONE, "EST of a whole budget after VE_CQ_ROOM");
  push(desc(mtr::JOB_EST, s + 2, group_prbs), mtr::VE_FBUDGET, "one group past the budget of slot s + 2");
  reset_and_pop("at the last soft reset");

  if (f.counter(kCntRefused) != uint32_t(refused)) {
    env.fail("CNT_REFUSED " + std::to_string(f.counter(kCntRefused)) + ", expected " + std::to_string(refused));
  }
  env.note("pushes refused " + std::to_string(refused));
}


// SHORT-BATCH FLOOD BESIDE A TENANT AT ITS FULL RESERVATION
// Tenant A runs 2-PRB groups, so every batch holds 12 or 24 vectors and
// costs SPAN. Each symbol it gets two 1-PRB jobs and three jobs that start
// and end on odd PRBs (a 12-vector batch at each end), filling its
// reservation to less than one batch. One more 1-PRB job must be refused
// with VE_ADMIT. B runs one 4-PRB-group job per symbol at its reservation.
// B's vectors follow its strobe at the FFT rate, so every batch of B is
// chosen in its own interval, and B's charge read just before the next
// strobe must equal the model's job cost exactly.
void test_sched_flood(Env& env) {
  Multi m(env);
  const int A = 0, B = 1;
  const int symbols = 3;
  const int sym = kFullSize ? 11400 : 2400;
  const int a_prbs = kFullSize ? 160 : 32, b_prbs = kFullSize ? 273 : 64;
  const double a_rate = 0.45, b_rate = kFullSize ? 0.385 : 0.5;

  // A's jobs of one symbol: prb0, nprb
  mtr::TenantCfg a_cfg;
  a_cfg.bundle = 0;
  auto cost_of = [&](int prb0, int nprb, const mtr::TenantCfg& cfg) {
    mtr::Desc d;
    d.type = mtr::JOB_UL;
    d.prb0 = prb0;
    d.nprb = nprb;
    d.kind = mtr::KIND_MMSE;
    return mtr::job_cost(m.b.sz, d, cfg);
  };
  std::vector<std::pair<int, int>> a_plan = {{5, 1}, {1, a_prbs - 1}, {7, 1}, {1, a_prbs - 1}};
  const uint32_t single = cost_of(5, 1, a_cfg);
  uint32_t a_cost = 0;
  for (const auto& j : a_plan) a_cost += cost_of(j.first, j.second, a_cfg);
  const uint32_t b_cost = [&] {
    mtr::TenantCfg c;
    c.bundle = 1;
    return cost_of(0, b_prbs, c);
  }();
  const int rsv_b = int(b_cost) + 20;
  const int rsv_a_target = kFullSize ? sym - rsv_b : 1160;
  // The last job of A fills the reservation to less than one short batch.
  int fill = 1;
  while (fill + 2 < a_prbs && a_cost + cost_of(1, fill + 2, a_cfg) + single <= uint32_t(rsv_a_target)) fill += 2;
  a_plan.push_back({1, fill});
  a_cost += cost_of(1, fill, a_cfg);
  const int rsv_a = int(a_cost) + int(single) / 2;

  m.bring_up((1u << A) | (1u << B), sym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = t == A ? a_prbs : b_prbs;
    c.bundle = t == A ? 0 : 1;
    c.rsv = uint16_t(t == A ? rsv_a : rsv_b);
    c.rate = t == A ? 120 : 100;
    c.ul_deadline = uint16_t(t == A ? 2 * sym : sym);
  });
  env.watchdog_cycles = 4 * uint64_t(sym);
  env.note(fmt2("A reserves %d for %d jobs a symbol", rsv_a, int(a_plan.size())) + fmt2(", short batch cost %d", int(single)) +
           fmt2(", B reserves %d for a job of cost %d", rsv_b, int(b_cost)));

  const int s1 = (env.slot() + 1) & 0xFF;
  mtr::Rng rng_a(env.seed * 7 + 1), rng_b(env.seed * 7 + 2);
  EstJob ea = m.make_est(A, s1, kLay, 0xF, 0, a_prbs, rng_a);
  EstJob eb = m.make_est(B, s1, kLay, 0xF, 0, b_prbs, rng_b);
  m.start_est(A, ea, true);
  m.start_est(B, eb, true);
  m.finish_est({{A, &ea}, {B, &eb}}, 400000);

  // Pushes of A against the model's admission, with the refused extra job
  mtr::AdmitState admit;
  admit.slot = env.slot();
  admit.sym = env.symbol();
  std::vector<Stream> jobs;
  jobs.reserve(size_t(symbols) * (a_plan.size() + 1));
  Cues cues;
  for (int k = 0; k < symbols; ++k) {
    for (const auto& j : a_plan) {
      jobs.push_back(m.make_ul(A, ea, s1, k, j.first, j.second, mtr::MOD_QPSK, rng_a));
      const int code = mtr::validate_push(m.b.sz, jobs.back().job.desc, m.b.cfg[A], m.b.host, admit);
      if (code != mtr::VE_NONE) env.fail("the model refuses a planned job of A with code " + std::to_string(code));
      expect_and_push(m, jobs.back());
    }
    mtr::Desc extra = jobs.back().job.desc;
    extra.tag = m.next_tag[A]++ & 0xFF;
    extra.prb0 = 9;
    extra.nprb = 1;
    const int code = mtr::validate_push(m.b.sz, extra, m.b.cfg[A], m.b.host, admit);
    if (code != mtr::VE_ADMIT) env.fail("the model gives code " + std::to_string(code) + " to A's job past its reservation");
    if (!m.b.push(A, extra).slverr) env.fail(fmt2("symbol %d: A's 1-PRB job past its reservation admitted (%d left)", k, rsv_a - int(a_cost)));
    std::vector<uint32_t> log = m.b.read_error_log(A);
    const uint32_t entry = mtr::error_entry(kElPush, mtr::VE_ADMIT, extra.tag, mtr::JOB_UL);
    if (log.size() != 1 || log[0] != entry) env.fail("A's error log after the refused job: " + (log.empty() ? std::string("empty") : hex32(log[0])));
    jobs.push_back(m.make_ul(B, eb, s1, k, 0, b_prbs, k % 4, rng_b));
    expect_and_push(m, jobs.back());
  }
  uint64_t at_a = 0;
  std::vector<uint64_t> strobe_at(size_t(symbols + 1), 0);
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot == s1 && symbol <= symbols) strobe_at[size_t(symbol)] = cycle;
    if (slot != s1 || symbol >= symbols) return;
    const size_t base = size_t(symbol) * (a_plan.size() + 1);
    at_a = cycle + 16;
    for (size_t n = 0; n < a_plan.size(); ++n) at_a = m.schedule(jobs[base + n], at_a, a_rate) + 1;
    m.schedule(jobs[base + a_plan.size()], cycle + 17, b_rate);
  };
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);

  // B's charge of every interval, read just before the strobe that ends it
  std::vector<int> charge;
  const uint64_t end = env.cycle() + uint64_t(symbols + 3) * sym;
  while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
    if (env.slot() == s1 && env.symbol() < symbols && int(charge.size()) == env.symbol() &&
        env.cycles_to_next_strobe() == 8) {
      const uint32_t status = env.read(tenant_reg(B, kStatus));
      charge.push_back(rsv_b - int(status >> 16));
      continue;
    }
    env.step();
    m.b.check_packets();
  }
  m.b.drain(2000);
  env.on_strobe = nullptr;
  for (int t : {A, B}) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }

  mtr::LatencyAllowance allow;
  allow.wait = mtr::first_op_bound(m.b.sz, false);
  allow.beat_cycles = 2;
  int worst = 1 << 30;
  for (int k = 0; k < symbols; ++k) {
    const Stream& s = jobs[size_t(k) * (a_plan.size() + 1) + a_plan.size()];
    const LlrPacket* p = m.packet_of(B, size_t(k));
    if (p == nullptr) {
      env.fail(fmt2("B's packet of symbol %d missing", k, 0));
      continue;
    }
    worst = std::min(worst, m.check_latency(s, *p, allow, "flood"));
    // Every batch of B is chosen before the strobe that ends its interval when
    // its latest first op lies before it.
    std::vector<mtr::BatchBound> bound = mtr::ul_latency_bound(m.b.sz, s.job.desc, m.b.cfg[B], s.accepted, allow);
    const bool inside = !bound.empty() && bound.back().issued < strobe_at[size_t(k + 1)];
    if (!inside) {
      env.fail(fmt2("symbol %d: B's last batch may be chosen after its interval, the charge check does not apply", k, 0));
      continue;
    }
    if (k >= int(charge.size())) {
      env.fail(fmt2("B's charge of interval %d not read", k, 0));
      continue;
    }
    env.note(fmt2("MEASURE sched_flood interval %d: B charged %d", k, charge[size_t(k)]) +
             fmt2(" of %d reserved, model job cost %d", rsv_b, int(b_cost)));
    if (charge[size_t(k)] != int(b_cost)) env.fail(fmt2("interval %d: B charged %d", k, charge[size_t(k)]) + fmt2(", the model's cost is %d", int(b_cost), 0));
  }
  env.note(fmt2("MEASURE sched_flood: smallest margin of a B batch to the reserved-share bound %d cycles", worst, 0));
}

}  // namespace

const std::vector<TestCase>& sched_tests() {
  static const std::vector<TestCase> tests = {
      {"late_refusal", test_late_refusal},
      {"sched_flood", test_sched_flood},
  };
  return tests;
}

}  // namespace tb
