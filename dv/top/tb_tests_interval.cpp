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
constexpr int kPrbs = 273;
constexpr int kRate = 255;

template <typename... Args>
std::string say(const char* format, Args... args) {
  char buf[640];
  std::snprintf(buf, sizeof(buf), format, args...);
  return buf;
}

struct LonePlan {
  int kind = mtr::KIND_ADMM;
  int iter = 8;
  bool every_group_admm = false;  // AUTO bank with every group ADMM
};

// ONE TENANT ALONE AGAINST ITS INTERVAL
// One UL job over 273 PRBs in 4-PRB groups is the only work of tenant 0. Its
// vectors arrive at RATE 255 from the strobe of its symbol, llr_m is always
// ready, and RSV equals SYM_CYCLES. The job must be admitted by the block and
// the model, end OK with the model's packet, and have its last LLR out before
// the next strobe. The feeder keeps the antenna ring below its size, because
// at this rate the backlog of a slow job outgrows the 2,048 entries.
void run_lone(Env& env, const LonePlan& plan) {
  if (!kFullSize) env.fatal("the case needs the full-size array and a 273-PRB carrier");
  Multi m(env);
  const mtr::Sizes& sz = m.b.sz;
  const int t = 0;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 1u << plan.kind;
    c.nprb = kPrbs;
    c.bundle = mtr::BUN_4;
    c.rsv = uint16_t(kSym);
    c.rate = kRate;
    c.ul_deadline = uint16_t(kSym - 1);
    if (plan.every_group_admm) {
      c.admm_budget = 255;
      c.auto_thr = 0xFFFFFFFFu;
    }
  });
  env.watchdog_cycles = 4 * uint64_t(kSym);
  mtr::Rng rng(env.seed * 0x9E3779B97F4A7C15ull + 7);
  mtr::AdmitState st;

  // BANK
  const int s1 = (env.slot() + 1) & 0xFF;
  EstJob est = m.make_est(t, s1, kLay, 0xF, 0, kPrbs, rng, plan.kind);
  const int groups = int(est.bank.admm.size());
  int model_admm = 0;
  for (bool a : est.bank.admm) model_admm += a ? 1 : 0;
  run_est(m, st, t, est);
  if (plan.kind == mtr::KIND_AUTO) {
    uint32_t built_admm = 0, built_mmse = 0;
    for (uint32_t bank = 0; bank < 2; ++bank) {
      built_admm += env.read(tenant_reg(t, kCntAutoAdmm + 8 * bank));
      built_mmse += env.read(tenant_reg(t, kCntAutoMmse + 8 * bank));
    }
    env.note(say("AUTO bank: the model builds %d of %d groups as ADMM, CNT_AUTO_ADMM %u, CNT_AUTO_MMSE %u", model_admm,
                 groups, built_admm, built_mmse));
    if (plan.every_group_admm && model_admm != groups) {
      env.fail(say("the model builds %d of %d AUTO groups as ADMM, the case did not occur", model_admm, groups));
    }
    if (built_admm != uint32_t(model_admm) || built_mmse != uint32_t(groups - model_admm)) {
      env.fail(say("CNT_AUTO_ADMM %u and CNT_AUTO_MMSE %u, the model builds %d and %d", built_admm, built_mmse, model_admm,
                   groups - model_admm));
    }
  }

  // JOB
  Stream job = m.make_ul(t, est, s1, 0, 0, kPrbs, mtr::MOD_QAM16, rng, plan.iter);
  mtr::TenantCfg costed = m.b.cfg[t];
  if (plan.kind == mtr::KIND_AUTO) costed.admm_budget = st.autos.data_budget(costed.admm_budget);
  const uint32_t cost = mtr::job_cost(sz, job.job.desc, costed);
  const std::vector<int> sizes = mtr::job_batches(job.job.desc, m.b.cfg[t]);
  const int jid = m.b.admitted[t] % 16;
  env.note(say("%s: %d groups, %zu batches, K = %d, cost %u against RSV %d", job.name.c_str(), groups, sizes.size(),
               plan.iter, cost, int(m.b.cfg[t].rsv)));
  const bool admitted = push_against_model(m, st, job, job.name);
  if (!admitted) env.fail(job.name + ": the block refuses the job");

  // RUN
  uint64_t strobe = 0, next = 0;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot == s1 && symbol == 0) strobe = cycle;
    if (slot == s1 && symbol == 1) next = cycle;
  };
  start_logs(env);
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  Feeder feed(m);
  feed.add(&job);
  bool armed = false;
  uint64_t end = env.cycle() + uint64_t(4) * kSym;
  while (admitted && m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
    if (!armed && strobe != 0) {
      feed.set_target(t, m.b.cfg[t].aing_size - 8, strobe);
      feed.set_rate(t, kRate / 256.0);
      end = strobe + uint64_t(3) * kSym;
      armed = true;
    }
    feed.step();
    env.step();
    m.b.check_packets();
  }
  m.b.drain(4000);

  // A batch started before an abort still iterates, so the logs stay on until the array is idle.
  env.step(2000);
  m.b.check_packets();
  env.on_strobe = nullptr;
  stop_logs();
  m.b.check_completions(t, 20000);
  check_clean(m, t);
  if (!admitted) return;

  // OUTCOME
  if (strobe == 0) env.fatal("the strobe of the job's symbol never came");
  if (next != 0 && next != strobe + kSym) {
    env.fail(say("the strobes of symbols 0 and 1 are %llu cycles apart, the test needs %d", (unsigned long long)(next - strobe),
                 kSym));
  }
  const uint64_t deadline = strobe + kSym;
  const LlrPacket* p = m.packet_of(t, size_t(job.order));
  if (p == nullptr) env.fatal(job.name + ": no llr_m packet");
  check_box(m, job, est, *p);

  // ADMM batches of the job, and every batch of the tenant by its first full op
  std::vector<std::string> problems;
  const std::vector<AdmmBatch> batches = admm_batches(drain_log(), mtr::tiles(sz), &problems);
  for (const std::string& text : problems) env.fail("drain probe: " + text);
  int started = 0, admm = 0, out_by_deadline = 0, vectors_by_deadline = 0, iterations = 0;
  uint64_t last_done = 0;
  for (const ArrayEvent& e : array_log().events) started += e.op_tenant == t && e.op_first && e.cycle >= strobe ? 1 : 0;
  for (const AdmmBatch& b : batches) {
    if (b.tenant != t || b.jid != jid || b.start < strobe) continue;
    ++admm;
    iterations += b.iterations;
    if (b.last_out != 0 && b.last_out < deadline) {
      ++out_by_deadline;
      vectors_by_deadline += b.nvec;
      last_done = std::max(last_done, b.last_out);
    }
  }
  const uint32_t cnt_iter = env.read(tenant_reg(t, kCntAdmmIter));
  if (admm == 0 || admm != started) {
    env.fail(say("%d ADMM batches among the %d batches of the tenant, the case did not occur", admm, started));
  }
  if (cnt_iter != uint32_t(iterations)) {
    env.fail(say("CNT_ADMM_ITER %u, the drain probe counts %d iterations", cnt_iter, iterations));
  }
  if (p->status == kStOk && admm != int(sizes.size())) {
    env.fail(job.name + say(": %d ADMM batches seen, the job has %zu", admm, sizes.size()));
  }

  const int64_t last = int64_t(p->last_cycle) - int64_t(strobe);
  const uint64_t due = strobe + (uint64_t(job.job.y.size()) * 256 + kRate - 1) / kRate;
  const int64_t held = feed.done_at(t) ? int64_t(feed.done_at(t)) - int64_t(due) : -1;
  const int n = int(sizes.size());
  // Cycles a batch over the whole job, or over the batches out by the deadline when it was cut short
  const bool whole = p->status == kStOk;
  const double per_batch = whole ? double(last) / n
                                 : out_by_deadline ? double(int64_t(last_done) - int64_t(strobe)) / out_by_deadline : 0.0;
  env.note("MEASURE " + env.test_name +
           say(": %s K = %d, status %d, last LLR %lld cycles after the strobe (next strobe at %d), cost %u, %d batches, "
               "%.1f cycles a batch%s against %.1f charged; %d ADMM batches started of %d, %d batches with %d vectors out "
               "by the deadline, CNT_ADMM_ITER %u; last vector fed %lld cycles after its RATE %d time",
               plan.kind == mtr::KIND_AUTO ? "AUTO" : "ADMM", plan.iter, p->status, (long long)last, kSym, cost, n,
               per_batch, whole ? "" : " (batches out by the deadline)", double(cost) / n, admm, started, out_by_deadline,
               vectors_by_deadline, cnt_iter, (long long)held, kRate));
  if (p->status != kStOk) env.fail(job.name + say(": the job ended with status %d, not OK", p->status));
  if (p->last_cycle >= deadline) {
    env.fail(job.name + say(": last LLR %lld cycles after the strobe, at or past the next strobe (%d)", (long long)last, kSym));
  }
}

// ADMM at K = 8
void test_interval_admm_lone(Env& env) {
  LonePlan plan;
  plan.kind = mtr::KIND_ADMM;
  plan.iter = 8;
  run_lone(env, plan);
}

// AUTO at K = 2 with every group ADMM
void test_interval_auto_lone(Env& env) {
  LonePlan plan;
  plan.kind = mtr::KIND_AUTO;
  plan.iter = 2;
  plan.every_group_admm = true;
  run_lone(env, plan);
}

}  // namespace

const std::vector<TestCase>& interval_tests() {
  static const std::vector<TestCase> tests = {
      {"interval_admm_lone", test_interval_admm_lone},
      {"interval_auto_lone", test_interval_auto_lone},
  };
  return tests;
}

}  // namespace tb
