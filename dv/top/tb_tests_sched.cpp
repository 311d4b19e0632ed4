#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>

#include "tb_flow.h"
#include "tb_plan.h"
#include "tb_probe.h"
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


// STROBE DURING ADMISSION, FULL INTERVAL
// Each trial fills interval x from the interval before its push, then places
// sym_stb -2 to +7 cycles from the csr_sch_push_valid cycle (the second access
// cycle of the DESC2 write) of a 1-PRB job charged to x, so that the strobe
// falls in every stage of its admission. The job must be refused with
// VE_ADMIT, as validate_push refuses it at the push cycle. Two jobs: UL of the
// push symbol (charged to the push interval) and DL of the next symbol at a
// lead of a whole symbol (the interval before it). After the strobe a 1-PRB
// probe charged to x, where a push can still reach it, must be refused as
// well. Every EL_PUSH entry and completion follows.
void test_admit_strobe_charge(Env& env) {
  Flow f(env);
  f.bring_up(24, mtr::BUN_4, [&](mtr::TenantCfg& c) {
    c.kinds = (1u << mtr::KIND_MMSE) | (1u << mtr::KIND_ZF);
    c.rsv = 400;
    c.dl_lead = uint16_t(f.sym_cycles);
  });
  const int t = f.t;
  mtr::AdmitState model;
  model.slot = env.slot();
  model.sym = env.symbol();
  env.on_strobe = [&](int, int symbol, uint64_t) { model.strobe(symbol == 0); };
  const mtr::TenantCfg& cfg = f.b.cfg[t];

  auto job = [&](int type, int64_t x, int nprb) {
    mtr::Desc d;
    d.type = type;
    d.tag = f.next_tag++ & 0xFF;
    const int64_t s = env.symbol() + (x - model.index);
    d.slot = int(env.slot() + s / kSymsPerSlot) & 0xFF;
    d.sym = int(s % kSymsPerSlot);
    d.prb0 = 0;
    d.nprb = nprb;
    d.mask = 0xF;
    d.layers = 1;
    d.kind = type == mtr::JOB_DL ? mtr::KIND_ZF : mtr::KIND_MMSE;
    d.mod = mtr::MOD_QPSK;
    return d;
  };
  std::vector<mtr::Desc> admitted;
  std::vector<uint32_t> refused;
  auto record = [&](const mtr::Desc& d, const ApbResult& r, int want, const std::string& what) {
    if (r.slverr != (want != mtr::VE_NONE)) {
      env.fail(what + ": push " + (r.slverr ? "refused" : "admitted") + ", the model gives code " + std::to_string(want));
    }
    if (r.slverr) {
      refused.push_back(mtr::error_entry(kElPush, want, d.tag, d.type));
    } else {
      admitted.push_back(d);
    }
  };
  auto push = [&](const mtr::Desc& d, const std::string& what) {
    model.queued = 0;
    model.unpopped = 0;
    const int want = mtr::validate_push(f.b.sz, d, cfg, f.b.host, model);
    record(d, f.b.push(t, d), want, what);
    return want;
  };
  auto strobe_now = [&]() {
    const uint64_t count = env.strobe_count();
    env.strobe_in(1);
    env.wait_until([&] { return env.strobe_count() != count; }, 10, "placed strobe");
  };

  const char* names[2] = {"UL of the push symbol", "DL at a whole-symbol lead"};
  int trials = 0, wrong = 0;
  for (int kind = 0; kind < 2; ++kind) {
    for (int offset = -2; offset <= 7; ++offset, ++trials) {
      const std::string what = std::string(names[kind]) + ", strobe at " + (offset < 0 ? "" : "+") + std::to_string(offset);
      while (env.symbol() > 9) {
        strobe_now();
        env.step(20);
      }
      env.step(20);
      const int64_t first = model.index + 1;
      const int64_t view = offset < 0 ? first + 1 : first;
      const int64_t x = kind == 0 ? view : view - 1;

      // fill x from the interval before the push, until a 1-PRB job no longer fits
      const uint32_t one = mtr::job_cost(f.b.sz, job(mtr::JOB_UL, x, 1), cfg);
      const uint32_t wide = mtr::job_cost(f.b.sz, job(mtr::JOB_UL, x, 16), cfg);
      uint32_t sum = 0;
      while (sum + wide <= cfg.rsv) {
        if (push(job(mtr::JOB_UL, x, 16), what + ", fill") != mtr::VE_NONE) env.fail(what + ": the model refuses a fill");
        sum += wide;
      }
      while (sum + one <= cfg.rsv) {
        if (push(job(mtr::JOB_UL, x, 1), what + ", fill") != mtr::VE_NONE) env.fail(what + ": the model refuses a fill");
        sum += one;
      }
      strobe_now();
      env.step(20);

      // the job, with the strobe placed against its push cycle
      const mtr::Desc d = kind == 0 ? job(mtr::JOB_UL, view, 1) : job(mtr::JOB_DL, view + 1, 1);
      mtr::AdmitState at_push = model;
      at_push.queued = 0;
      at_push.unpopped = 0;
      if (offset < 0) at_push.strobe(env.symbol() == kSymsPerSlot - 1);
      const int want = mtr::validate_push(f.b.sz, d, cfg, f.b.host, at_push);
      if (want != mtr::VE_ADMIT) env.fail(what + ": the model gives code " + std::to_string(want) + " to a job over a full interval");
      if (want == mtr::VE_NONE) model.charge = at_push.charge;
      std::array<uint32_t, 3> w = d.pack();
      env.write(tenant_reg(t, kDesc0), w[0]);
      env.write(tenant_reg(t, kDesc1), w[1]);
      env.strobe_in(2 + offset);
      const uint64_t setup = env.cycle();
      const ApbResult r = env.apb(true, tenant_reg(t, kDesc2), w[2]);
      if (env.last_sym_stb() != setup + 2 + uint64_t(offset) || r.access_cycles != 9) {
        env.fail(what + ": strobe at cycle " + std::to_string(long(env.last_sym_stb() - setup)) + " of the write, " +
                 std::to_string(r.access_cycles) + " access cycles, the placement is lost");
      }
      if (r.slverr != (want != mtr::VE_NONE)) ++wrong;
      record(d, r, want, what);
      env.step(10);

      // a probe of the charge of x, where a push can still reach it
      if (x >= model.index) {
        push(job(mtr::JOB_UL, x, 1), what + ", probe");
      } else if (x == model.index - 1) {
        push(job(mtr::JOB_DL, x + 2, 1), what + ", probe");
      }

      // entries of the admitted jobs, which end at the head without a bank or after their deadline
      env.step(200);
      for (const mtr::Desc& a : admitted) {
        const uint32_t got = env.read(tenant_reg(t, kCqHead));
        const int status = int(got >> 8) & 0xF;
        if ((got >> 31) == 0 || int(got & 0xFF) != a.tag || int(got >> 12 & 3) != a.type ||
            (status != mtr::ST_NOT_READY && status != mtr::ST_DEADLINE)) {
          env.fail(what + ": completion " + hex32(got) + " for tag " + std::to_string(a.tag));
        }
      }
      admitted.clear();
      std::vector<uint32_t> log;
      for (uint32_t e : f.b.read_error_log(t)) {
        if (((e >> 4) & 0xF) == kElPush) log.push_back(e);
      }
      if (log != refused) {
        env.fail(what + ": " + std::to_string(log.size()) + " EL_PUSH entries, expected " + std::to_string(refused.size()));
      }
      refused.clear();
    }
  }
  env.on_strobe = nullptr;
  env.note("MEASURE admit_strobe_charge: " + std::to_string(trials) + " pushes across a strobe, " + std::to_string(wrong) +
           " verdicts differ from the model");
}

// SHORT-BATCH FLOOD BESIDE A TENANT AT ITS FULL RESERVATION
// Tenant A runs 2-PRB groups, so every batch holds 12 or 24 vectors and
// costs SPAN. Each symbol it gets two 1-PRB jobs and three jobs that start
// on an odd PRB (a 12-vector batch first), filling its reservation to less
// than one batch. One more 1-PRB job must be refused
// with VE_ADMIT. B runs one 4-PRB-group job per symbol at its reservation.
// B's vectors follow its strobe at the FFT rate, so every batch of B is
// chosen in its own interval, and B's charge read just before the next
// strobe must equal the model's job cost exactly.
void test_sched_flood(Env& env) {
  Multi m(env);
  const int A = 0, B = 1;
  const int symbols = 3;
  const int sym = kFullSize ? 11400 : 2400;
  const int a_prbs = kFullSize ? 128 : 32, b_prbs = kFullSize ? 273 : 64;
  const double a_rate = 0.5, b_rate = kFullSize ? 0.385 : 0.45;
  const std::vector<int> rates = {128, kFullSize ? 100 : 116};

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
  std::vector<std::pair<int, int>> a_plan = {{5, 1}, {7, 1}, {1, a_prbs - 1}, {1, a_prbs - 1}};
  const uint32_t single = cost_of(5, 1, a_cfg);
  uint32_t a_cost = 0;
  for (const auto& j : a_plan) a_cost += cost_of(j.first, j.second, a_cfg);
  const uint32_t b_cost = [&] {
    mtr::TenantCfg c;
    c.bundle = 1;
    return cost_of(0, b_prbs, c);
  }();
  // B's RSV covers its job and passes the share check beside A at the rest of the symbol.
  int rsv_b = int(b_cost) + 20;
  int rsv_a_target = kFullSize ? sym - rsv_b : 1160;
  for (int round = 0; round < 8; ++round) {
    if (kFullSize) rsv_a_target = sym - rsv_b;
    rsv_b = std::max(rsv_b, mtr::share_rsv_min(m.b.sz, rates[1], mtr::turn_quantum(rsv_a_target)));
  }
  if (kFullSize) rsv_a_target = sym - rsv_b;
  // The last job of A fills the reservation to less than one short batch.
  int fill = 1;
  while (fill + 2 < a_prbs && a_cost + cost_of(1, fill + 2, a_cfg) + single <= uint32_t(rsv_a_target)) fill += 2;
  a_plan.push_back({1, fill});
  a_cost += cost_of(1, fill, a_cfg);
  const int rsv_a = int(a_cost) + int(single) / 2;

  // B's rings are the smallest the host page takes, and A gets the rest.
  const MixRings rings = mix_rings(m.b.sz, {rsv_a, rsv_b}, rates, 0x3, B);
  m.bring_up((1u << A) | (1u << B), sym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = t == A ? a_prbs : b_prbs;
    c.bundle = t == A ? 0 : 1;
    c.rsv = uint16_t(t == A ? rsv_a : rsv_b);
    c.rate = rates[size_t(t)];
    c.aing_base = c.ling_base = t == A ? 0 : rings.entries[A];
    c.aing_size = c.ling_size = rings.entries[size_t(t)];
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
  // A's vectors of a job start once the job two places ahead of it has its packet, so the
  // job is bound (at most two UL jobs of a tenant are active), and no earlier than its strobe.
  std::vector<const Stream*> a_jobs;
  for (const Stream& s : jobs) {
    if (s.tenant == A) a_jobs.push_back(&s);
  }
  size_t a_next = 0;
  uint64_t a_free = 0;
  std::vector<uint64_t> strobe_at(size_t(symbols + 1), 0);
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot == s1 && symbol <= symbols) strobe_at[size_t(symbol)] = cycle;
    if (slot != s1 || symbol >= symbols) return;
    m.schedule(jobs[size_t(symbol) * (a_plan.size() + 1) + a_plan.size()], cycle + 17, b_rate);
  };
  auto feed_a = [&]() {
    if (a_next >= a_jobs.size()) return;
    const Stream& s = *a_jobs[a_next];
    const int symbol = s.job.desc.sym;
    if (env.slot() != s1 || env.symbol() < symbol) return;
    if (a_next >= 2 && m.packet_of(A, size_t(a_jobs[a_next - 2]->order)) == nullptr) return;
    a_free = m.schedule(s, std::max(env.cycle() + 20, a_free + 1), a_rate) + 1;
    ++a_next;
  };
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);

  // B's charge of every interval, read just before the strobe that ends it
  std::vector<int> charge;
  const uint64_t end = env.cycle() + uint64_t(symbols + 3) * sym;
  while ((m.b.packets_pending() || int(charge.size()) < symbols) && env.cycle() < end &&
         env.fail_count() <= env.max_failures) {
    if (env.slot() == s1 && env.symbol() < symbols && int(charge.size()) == env.symbol() &&
        env.cycles_to_next_strobe() == 8) {
      const uint32_t status = env.read(tenant_reg(B, kStatus));
      charge.push_back(rsv_b - int(status >> 16));
      continue;
    }
    feed_a();
    env.step();
    m.b.check_packets();
  }
  env.wait_until([&] { return strobe_at[size_t(symbols)] != 0; }, uint64_t(sym), "strobe after the last interval");
  m.b.drain(2000);
  env.on_strobe = nullptr;
  for (int t : {A, B}) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }

  mtr::LatencyAllowance allow;
  allow.wait = first_op_allowance(m.b, m.tenants, B);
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
    // Every batch of B was chosen in its interval when its packet ended before the next strobe.
    const bool inside = p->last_cycle < strobe_at[size_t(k + 1)];
    if (!inside) {
      env.note(fmt2("symbol %d: B's packet ends %d cycles after its interval", k,
                    int(p->last_cycle) - int(strobe_at[size_t(k + 1)])) +
               fmt2(", last vector %d cycles after the strobe", int(s.accepted.back()) - int(strobe_at[size_t(k)])));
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

// 100 + 40 + 40 + 20 MHZ AT PEAK LOAD
// Every tenant runs one UL job over its whole carrier in every symbol at
// 256-QAM, MMSE on three and ADMM at K = 3 on the 20 MHz tenant. Vectors
// follow each strobe at the tenant's peak rate and llr_m TREADY is low on a
// random 10% of cycles. The 100 MHz tenant's rings are the smallest the host
// page takes, and its RSV is raised to pass the share check. The layout build
// runs half the carriers at half the rates, because the ring check of four
// tenants at 100 + 40 + 40 + 20 asks for more than 2,048 entries there.
void test_mix4(Env& env) {
  Multi m(env);
  const int symbols = std::min(14, env.plusarg("symbols", 3));
  const int sym = kFullSize ? 11400 : 3000;
  const int admm_tenant = 3;
  const int fast = 0;
  const int iter = 3;
  const std::vector<int> rates = kFullSize ? std::vector<int>{100, 40, 40, 20} : std::vector<int>{50, 20, 20, 10};
  const int prbs[4] = {kFullSize ? 273 : 28, kFullSize ? 106 : 12, kFullSize ? 106 : 12, kFullSize ? 51 : 6};
  std::vector<int> rsv = kFullSize ? std::vector<int>{4000, 2000, 2000, 2400} : std::vector<int>{1000, 500, 500, 600};
  const int cmem[5] = {0, kFullSize ? 3456 : 112, kFullSize ? 4816 : 160, kFullSize ? 6176 : 208, m.b.sz.cmem_depth()};
  const int egress[4] = {2048, 768, 768, 512};

  // Shares and rings from the host page's checks
  fit_shares(m.b.sz, rsv, rates, 0xF);
  const MixRings rings = mix_rings(m.b.sz, rsv, rates, 0xF, fast);
  int ring_base = 0;
  m.bring_up(0xF, sym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = prbs[t];
    c.kinds = 0xF;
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
    c.egr_base = 0;
    for (int u = 0; u < t; ++u) c.egr_base += egress[u];
    c.egr_size = egress[t];
  });
  env.note(fmt2("reservations %d, %d", rsv[0], rsv[1]) + fmt2(", %d, %d", rsv[2], rsv[3]) +
           fmt2("; rings %d, %d", rings.entries[0], rings.entries[1]) + fmt2(", %d, %d", rings.entries[2], rings.entries[3]));
  env.watchdog_cycles = 100000;
  const int s1 = (env.slot() + 1) & 0xFF;
  std::vector<mtr::Rng> rng;
  for (int t = 0; t < kTen; ++t) rng.emplace_back(env.seed * 15485863ull + uint64_t(t));
  std::vector<EstJob> est;
  for (int t = 0; t < kTen; ++t) {
    est.push_back(m.make_est(t, s1, kLay, 0xF, 0, prbs[t], rng[size_t(t)], t == admm_tenant ? mtr::KIND_ADMM : mtr::KIND_MMSE));
  }
  for (int t = 0; t < kTen; ++t) m.start_est(t, est[size_t(t)], true);
  std::vector<std::pair<int, EstJob*>> done;
  for (int t = 0; t < kTen; ++t) done.push_back({t, &est[size_t(t)]});
  m.finish_est(done, 400000);
  env.note("banks ready");

  std::vector<Stream> jobs;
  jobs.reserve(size_t(kTen * symbols));
  Cues cues;
  for (int k = 0; k < symbols; ++k) {
    for (int t = 0; t < kTen; ++t) {
      jobs.push_back(m.make_ul(t, est[size_t(t)], s1, k, 0, prbs[t], mtr::MOD_QAM256, rng[size_t(t)],
                               t == admm_tenant ? iter : 1));
      cues.ul(jobs.back(), s1, k, uint64_t(16 + t), rates[size_t(t)] / 256.0);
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
  for (int k = 0; k < symbols; ++k) {
    const Stream& s = jobs[size_t(kTen * k + admm_tenant)];
    const LlrPacket* p = m.packet_of(admm_tenant, size_t(k));
    if (p) check_box(m, s, est[admm_tenant], *p);
  }

  // Last LLR of every symbol over the four tenants
  for (int k = 0; k < symbols; ++k) {
    uint64_t first = ~0ull, last = 0;
    for (int t = 0; t < kTen; ++t) {
      const Stream& s = jobs[size_t(kTen * k + t)];
      const LlrPacket* p = m.packet_of(t, size_t(k));
      if (s.accepted.empty() || p == nullptr) continue;
      first = std::min(first, s.accepted.front());
      last = std::max(last, p->last_cycle);
    }
    if (last > first) env.note(fmt2("MEASURE mix4 symbol %d: last LLR %d cycles after the first subcarrier", k, int(last - first)));
  }

  // Ring peaks against the bounds with each tenant's own load and drain turns
  std::vector<mtr::Desc> descs;
  for (int t = 0; t < kTen; ++t) descs.push_back(jobs[size_t(t)].job.desc);
  check_drain_ring_peaks(env, m.b, rings, 0xF, 0xF, descs);
}

// 100 MHZ MMSE TENANT BESIDE ADMM AND AUTO LOAD AT K = 8
// Tenant 1 (100 MHz) runs one MMSE job over its carrier per symbol at
// 256-QAM. Tenant 0 (40 MHz) runs AUTO and tenant 2 (40 MHz) ADMM, both at
// K = 8, with ADMM for most AUTO groups. Tenant 3 (20 MHz) runs AUTO at K = 8,
// or MMSE in the fast-tenant form. Reservations equal the job costs, with the
// RSV of any tenant raised to pass the share check. Every tenant's vectors
// follow each strobe at its peak rate and llr_m TREADY is low on a random 10%
// of cycles. The fast tenant's rings are the smallest the host page takes.
// The others get rings that hold a whole job, because their batches cost up
// to three array cycles a vector. No tenant may overflow or miss a deadline.
void run_admm_load(Env& env, bool mmse_fourth) {
  Multi m(env);
  AdmmMix x = admm_mix();
  const int kinds[4] = {mtr::KIND_AUTO, mtr::KIND_MMSE, mtr::KIND_ADMM, mmse_fourth ? mtr::KIND_MMSE : mtr::KIND_AUTO};
  const int job_prbs[4] = {kFullSize ? 36 : 16, x.job_prbs[1], kFullSize ? 36 : 12, kFullSize ? 32 : x.prbs[3]};
  int budget[4];
  for (int t = 0; t < kTen; ++t) {
    x.kind[t] = kinds[t];
    x.job_prbs[t] = job_prbs[t];
    const int groups = (job_prbs[t] + 3) / 4;
    budget[t] = kinds[t] == mtr::KIND_AUTO ? groups - groups / 4 : 0;
  }
  const int symbols = std::min(14, env.plusarg("symbols", 3));
  const int fast = x.fast;
  const std::vector<int> rates(x.rate, x.rate + kTen);
  env.max_failures = 200;

  // Reservations equal to the job costs, raised to pass the share check
  std::vector<int> rsv(kTen), own(kTen);
  for (int t = 0; t < kTen; ++t) {
    mtr::TenantCfg c;
    c.bundle = 1;
    c.admm_budget = budget[t];
    mtr::Desc d;
    d.nprb = x.job_prbs[t];
    d.kind = x.kind[t];
    d.iter = x.kind[t] == mtr::KIND_MMSE ? 1 : x.iter;
    rsv[size_t(t)] = int(mtr::job_cost(m.b.sz, d, c));
    own[size_t(t)] = 12 * x.job_prbs[t];
  }
  fit_shares(m.b.sz, rsv, rates, 0xF);
  const MixRings rings = mix_rings(m.b.sz, rsv, rates, 0xF, fast, own);
  int ring_base = 0;
  m.bring_up(0xF, x.sym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = x.prbs[t];
    c.kinds = 0xF;
    c.rsv = uint16_t(rsv[size_t(t)]);
    c.rate = x.rate[t];
    c.ul_deadline = uint16_t(2 * x.sym);
    c.admm_budget = budget[t];
    c.auto_thr = 0x7FFFFFFF;
    c.cmem_base = x.cmem[t];
    c.cmem_limit = x.cmem[t + 1];
    c.aing_base = ring_base;
    c.aing_size = rings.entries[size_t(t)];
    c.ling_base = ring_base;
    c.ling_size = rings.entries[size_t(t)];
    ring_base += rings.entries[size_t(t)];
    c.egr_base = 0;
    for (int u = 0; u < t; ++u) c.egr_base += x.egress[u];
    c.egr_size = x.egress[t];
  });
  const uint32_t enabled = env.read(kHostTenEn);
  if (enabled != 0xF) {
    env.fatal("host page refused the mix at enable: TEN_EN " + hex32(enabled) +
              fmt2(", fast tenant RSV %d, ring %d", rsv[size_t(fast)], rings.entries[size_t(fast)]));
  }
  env.note(fmt2("reservations %d, %d", rsv[0], rsv[1]) + fmt2(", %d, %d", rsv[2], rsv[3]) +
           fmt2("; rings %d, %d", rings.entries[0], rings.entries[1]) + fmt2(", %d, %d", rings.entries[2], rings.entries[3]));
  env.watchdog_cycles = 100000;
  const int s1 = (env.slot() + 1) & 0xFF;
  std::vector<mtr::Rng> rng;
  for (int t = 0; t < kTen; ++t) rng.emplace_back(env.seed * 7919ull + uint64_t(t));
  std::vector<EstJob> est;
  for (int t = 0; t < kTen; ++t) est.push_back(m.make_est(t, s1, kLay, 0xF, 0, x.job_prbs[t], rng[size_t(t)], x.kind[t]));
  for (int t = 0; t < kTen; ++t) m.start_est(t, est[size_t(t)], true);
  std::vector<std::pair<int, EstJob*>> done;
  for (int t = 0; t < kTen; ++t) done.push_back({t, &est[size_t(t)]});
  m.finish_est(done, 400000);

  // AUTO groups built as ADMM, model and counters
  for (int t = 0; t < kTen; ++t) {
    if (x.kind[t] != mtr::KIND_AUTO) continue;
    int model_admm = 0;
    for (bool a : est[size_t(t)].bank.admm) model_admm += a ? 1 : 0;
    const int groups = int(est[size_t(t)].bank.records.size());
    const uint32_t counted = env.read(tenant_reg(t, kCntAutoAdmm)) + env.read(tenant_reg(t, kCntAutoAdmm + 8));
    env.note(fmt2("tenant %d AUTO bank: %d", t, model_admm) + fmt2(" of %d groups ADMM, CNT_AUTO_ADMM %d", groups, int(counted)));
    if (2 * model_admm <= groups) env.fail(fmt2("tenant %d: AUTO builds only %d groups as ADMM", t, model_admm));
    if (int(counted) != model_admm) env.fail(fmt2("tenant %d: CNT_AUTO_ADMM %d", t, int(counted)) + fmt2(", model %d", model_admm));
  }

  std::vector<Stream> jobs;
  jobs.reserve(size_t(kTen * symbols));
  Cues cues;
  for (int k = 0; k < symbols; ++k) {
    for (int t = 0; t < kTen; ++t) {
      const int mod = t == fast ? mtr::MOD_QAM256 : (k + t) % 3;
      jobs.push_back(m.make_ul(t, est[size_t(t)], s1, k, 0, x.job_prbs[t], mod, rng[size_t(t)],
                               x.kind[t] == mtr::KIND_MMSE ? 1 : x.iter));
      cues.ul(jobs.back(), s1, k, uint64_t(16 + t), x.rate[t] / 256.0);
    }
  }
  for (Stream& s : jobs) expect_and_push(m, s);
  env.sink.stall_prob = 0.10;
  cues.arm(m);
  ring_levels().clear_peaks();
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  run_to_end(m, uint64_t(symbols + 3) * x.sym);
  env.on_strobe = nullptr;

  // Overflows, deadline misses and error logs of every tenant
  int overflows = 0, misses = 0;
  for (int t = 0; t < kTen; ++t) {
    const int over = int(env.read(tenant_reg(t, kCntAbort + 4 * mtr::ST_OVERFLOW)));
    const int late = int(env.read(tenant_reg(t, kCntAbort + 4 * mtr::ST_DEADLINE)));
    overflows += over;
    misses += late;
    env.note("MEASURE " + env.test_name + fmt2(" tenant %d: OVERFLOW %d", t, over) + fmt2(", DEADLINE %d", late));
    const std::vector<uint32_t> log = m.b.read_error_log(t);
    for (size_t k = 0; k < log.size() && k < 4; ++k) env.note(fmt2("tenant %d error log ", t) + hex32(log[k]));
    if (!log.empty()) env.fail(fmt2("tenant %d: %d error-log entries", t, int(log.size())));
  }
  for (int t = 0; t < kTen; ++t) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }
  for (int k = 0; k < symbols; ++k) {
    for (int t = 0; t < kTen; ++t) {
      if (x.kind[t] == mtr::KIND_MMSE) continue;
      const LlrPacket* p = m.packet_of(t, size_t(k));
      if (p) check_box(m, jobs[size_t(kTen * k + t)], est[size_t(t)], *p);
    }
  }

  // Ring peaks against the bounds with each tenant's own load and drain turns
  std::vector<mtr::Desc> descs;
  for (int t = 0; t < kTen; ++t) descs.push_back(jobs[size_t(t)].job.desc);
  check_drain_ring_peaks(env, m.b, rings, 0xF, 0xF, descs);
  env.note("MEASURE " + env.test_name + fmt2(": %d symbols, %d OVERFLOW", symbols, overflows) +
           fmt2(" and %d DEADLINE aborts over all tenants, fast tenant %d packets", misses, int(m.b.received_log[fast].size())));
}

void test_isolation_admm_load(Env& env) { run_admm_load(env, false); }
void test_isolation_admm_fast(Env& env) { run_admm_load(env, true); }

}  // namespace

const std::vector<TestCase>& sched_tests() {
  static const std::vector<TestCase> tests = {
      {"late_refusal", test_late_refusal},
      {"admit_strobe_charge", test_admit_strobe_charge},
      {"sched_flood", test_sched_flood},
      {"mix4", test_mix4},
      {"isolation_admm_load", test_isolation_admm_load},
      {"isolation_admm_fast", test_isolation_admm_fast},
  };
  return tests;
}

}  // namespace tb
