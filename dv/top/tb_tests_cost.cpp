#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <string>

#include "tb_plan.h"
#include "tb_probe.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr int kHold = 1000000;  // keeps the next strobe away until the test moves it

template <typename... Args>
std::string say(const char* format, Args... args) {
  char buf[512];
  std::snprintf(buf, sizeof(buf), format, args...);
  return buf;
}

int admm_groups_built(Multi& m, int t) {
  uint32_t n = 0;
  for (int bank = 0; bank < 2; ++bank) n += m.env.read(tenant_reg(t, kCntAutoAdmm + 8 * uint32_t(bank)));
  return int(n);
}

int admm_groups(const mtr::Bank& bank) {
  int n = 0;
  for (bool a : bank.admm) n += a ? 1 : 0;
  return n;
}

// Strobe cycle of every (slot, symbol) while armed, before the cues run.
struct StrobeTimes {
  std::map<int, uint64_t> at;
  void arm(Env& env, Cues& cues, Multi& m) {
    cues.arm(m);
    auto cued = env.on_strobe;
    env.on_strobe = [this, cued](int slot, int symbol, uint64_t cycle) {
      at[(slot << 4) | symbol] = cycle;
      cued(slot, symbol, cycle);
    };
  }
  uint64_t of(int slot, int symbol) const {
    auto it = at.find(((slot & 0xFF) << 4) | symbol);
    return it == at.end() ? 0 : it->second;
  }
};

// Every admitted job ends OK (the scoreboard compares its packet and entry) and its last LLR
// leaves llr_m before the strobe that ends its interval.
int check_in_interval(Multi& m, const std::vector<Stream*>& jobs, const StrobeTimes& times, int sym) {
  int late = 0;
  for (const Stream* s : jobs) {
    const LlrPacket* p = m.packet_of(s->tenant, size_t(s->order));
    const uint64_t strobe = times.of(s->job.desc.slot, s->job.desc.sym);
    if (p == nullptr || strobe == 0) {
      m.env.fail(s->name + ": no packet or no strobe of its symbol");
      ++late;
      continue;
    }
    const int64_t after = int64_t(p->last_cycle) - int64_t(strobe);
    m.env.note("MEASURE " + m.env.test_name + " " + s->name +
               say(": %d PRBs, status %d, last LLR %lld cycles after its strobe (interval %d)", s->job.desc.nprb, p->status,
                   (long long)after, sym));
    if (after >= sym || p->status != mtr::ST_OK) {
      m.env.fail(s->name + say(": last LLR %lld cycles after its strobe with status %d, not within the interval of %d cycles",
                               (long long)after, p->status, sym));
      ++late;
    }
  }
  return late;
}

// SHORT ADMM BATCHES AT K = 8
// A batch of v vectors holds the array for K max(v / TILES, TILE_RT) cycles
// of tile ops, because mtr_admm iterates one batch at a time. At full size
// an ADMM job over 90 PRBs on 2-PRB groups at K = 8 (45 batches of 24
// vectors) costs 45 x 135 + 48 against RSV 4,000 and must be refused. The
// largest job the model admits then runs from the target strobe at one vector
// per cycle, with its deadline at the next strobe, and must end OK with its
// last LLR inside its interval. At 8 antennas and 4 layers only a 1-PRB batch
// is shorter than TILES x TILE_RT vectors, so sixteen 1-PRB jobs of one
// symbol take the place of the long job there, each sending its vectors as
// soon as it can be bound, and the jobs that the model admits must end OK
// inside the interval.
void test_admm_short_batch_cost(Env& env) {
  Multi m(env);
  const int t = 0;
  const int sym = kFullSize ? 4000 : 1500;
  const int bank_prbs = kFullSize ? 90 : 16;
  m.bring_up(1u << t, sym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.bundle = mtr::BUN_2;
    c.rsv = uint16_t(sym);
    c.ul_deadline = uint16_t(sym - 1);
    c.fbud = 200;
  });
  env.watchdog_cycles = 20 * sym;
  m.several_per_symbol = true;
  mtr::Rng rng(env.seed * 29 + 1);
  mtr::AdmitState st;
  const int s1 = (env.slot() + 1) & 0xFF;
  EstJob est = m.make_est(t, s1, kLay, 0xF, 0, bank_prbs, rng, mtr::KIND_ADMM);
  run_est(m, st, t, est);
  env.note(say("ADMM bank of %d groups of 2 PRBs", int(est.bank.records.size())));

  // The long job, or the 1-PRB jobs, of symbol 1
  std::vector<Stream> jobs;
  jobs.reserve(40);
  std::vector<Stream*> admitted;
  Cues cues;
  const int first_count = kFullSize ? 1 : 16;
  for (int k = 0; k < first_count; ++k) {
    const int prb0 = kFullSize ? 0 : k % bank_prbs;
    const int nprb = kFullSize ? bank_prbs : 1;
    jobs.push_back(m.make_ul(t, est, s1, 1, prb0, nprb, mtr::MOD_QAM64, rng, 8));
    Stream& s = jobs.back();
    env.note(say("symbol 1 job %d: %d PRBs at K = 8 cost %u", k, nprb, mtr::job_cost(m.b.sz, s.job.desc, m.b.cfg[t])));
    if (push_against_model(m, st, s, say("symbol 1 job %d", k))) {
      admitted.push_back(&s);
      if (kFullSize) cues.ul(s, s1, 1, 1, 1.0);
    }
  }
  if (kFullSize) {
    mtr::Desc probe = jobs[0].job.desc;
    probe.nprb = 2;
    int fit = 0;
    for (int n = 2; n <= bank_prbs; n += 2) {
      probe.nprb = n;
      if (mtr::job_cost(m.b.sz, probe, m.b.cfg[t]) <= uint32_t(sym)) fit = n;
    }
    probe.nprb = fit;
    env.note(say("the largest job the model admits: %d PRBs at a cost of %u", fit, mtr::job_cost(m.b.sz, probe, m.b.cfg[t])));
    jobs.push_back(m.make_ul(t, est, s1, 3, 0, fit, mtr::MOD_QAM64, rng, 8));
    Stream& s = jobs.back();
    if (push_against_model(m, st, s, "symbol 3 job")) {
      admitted.push_back(&s);
      cues.ul(s, s1, 3, 1, 1.0);
    }
  }
  if (admitted.empty()) env.fatal("no job admitted");

  StrobeTimes times;
  times.arm(env, cues, m);
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  if (kFullSize) {
    run_to_end(m, uint64_t(8) * sym);
  } else {
    // A job's vectors are taken only once it is bound, and at most two UL jobs of a tenant are,
    // so each 1-PRB job sends its vectors at one per cycle once the job two ahead has its packet.
    const uint64_t end = env.cycle() + uint64_t(8) * sym;
    size_t next = 0;
    while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
      if (times.of(s1, 1) != 0 && next < admitted.size() &&
          (next < 2 || m.packet_of(t, size_t(admitted[next - 2]->order)) != nullptr)) {
        m.schedule(*admitted[next], env.cycle() + 1, 1.0);
        ++next;
      }
      env.step();
      m.b.check_packets();
    }
    m.b.drain(2000);
  }
  env.on_strobe = nullptr;
  m.b.check_completions(t, 20000);
  check_clean(m, t);
  check_in_interval(m, admitted, times, sym);
}

// AUTO JOB AFTER A LOWERED ADMM BUDGET
// An AUTO EST job of 16 PRBs builds four ADMM groups at budget 4 and
// threshold 0xFFFFFFFF. Budget 0 is committed, and an AUTO UL job over the
// 16 PRBs is pushed. Its b* is the bank's budget, so it is costed with four
// ADMM groups. RSV is that cost, so a 1-PRB AUTO job of the same symbol,
// for which a charge at budget 0 would leave room, must be refused. The
// job's LLRs must match the model on the bank of four ADMM groups, with no
// checker firing.
void run_lowered(Env& env) {
  Multi m(env);
  const int t = 0;
  const int sym = 3000;
  const int nprb = 16;
  const int iter = 8;
  mtr::Desc job_desc;
  job_desc.type = mtr::JOB_UL;
  job_desc.kind = mtr::KIND_AUTO;
  job_desc.nprb = nprb;
  job_desc.iter = iter;
  mtr::TenantCfg at_four;
  at_four.bundle = mtr::BUN_4;
  at_four.admm_budget = 4;
  const uint32_t cost = mtr::job_cost(m.b.sz, job_desc, at_four);
  m.bring_up(1u << t, sym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 1u << mtr::KIND_AUTO;
    c.nprb = nprb;
    c.bundle = mtr::BUN_4;
    c.admm_budget = 4;
    c.auto_thr = 0xFFFFFFFFu;
    c.ul_deadline = uint16_t(2 * sym);
    c.rsv = uint16_t(cost);
  });
  env.watchdog_cycles = 4 * kHold;
  m.several_per_symbol = true;
  mtr::Rng rng(env.seed * 31 + 1);
  mtr::AdmitState st;

  const int n = (env.slot() + 1) & 0xFF;
  env.advance_to(n, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  const int target = (n + 2) & 0xFF;
  EstJob est = m.make_est(t, target, kLay, 0xF, 0, nprb, rng, mtr::KIND_AUTO);
  const int want_admm = admm_groups(est.bank);
  if (want_admm != 4) env.fail(say("the model builds %d ADMM groups at budget 4, expected 4", want_admm));
  run_est(m, st, t, est);
  if (admm_groups_built(m, t) != want_admm) {
    env.fail(say("CNT_AUTO_ADMM %d after the EST job, the model builds %d", admm_groups_built(m, t), want_admm));
  }

  // Budget 0 from the strobe of slot n + 1 on
  m.b.cfg[t].admm_budget = 0;
  m.b.write_config(t);
  env.strobe_in(1);
  env.wait_until([&] { return env.slot() == ((n + 1) & 0xFF); }, 10, "slot strobe with the lowered budget");
  env.strobe_in(kHold);
  if (env.read(tenant_reg(t, kCommit)) & 1) env.fail("COMMIT still set after the slot strobe");

  std::vector<Stream> jobs;
  jobs.reserve(2);
  jobs.push_back(m.make_ul(t, est, target, 1, 0, nprb, mtr::MOD_QAM16, rng, iter));
  Stream& job = jobs.back();
  const mtr::TenantCfg own = m.b.cfg[t];
  mtr::TenantCfg starred = own;
  starred.admm_budget = st.autos.data_budget(own.admm_budget);
  const uint32_t cost_own = mtr::job_cost(m.b.sz, job.job.desc, own);
  env.note(say("UL job over %d PRBs: b* %d, cost %u with drain term %u; at its own budget 0 it would cost %u", nprb,
               starred.admm_budget, mtr::job_cost(m.b.sz, job.job.desc, starred), mtr::drain_term(m.b.sz, job.job.desc, starred),
               cost_own));
  if (starred.admm_budget != 4 || mtr::job_cost(m.b.sz, job.job.desc, starred) != cost || cost <= cost_own) {
    env.fail("the model does not cost the job with the bank's budget");
  }

  Cues cues;
  if (push_against_model(m, st, job, "AUTO UL job after the lowered budget")) cues.ul(job, target, 1, 16, 0.5);
  jobs.push_back(m.make_ul(t, est, target, 1, 0, 1, mtr::MOD_QPSK, rng, iter));
  Stream& probe = jobs.back();
  env.note(say("1-PRB job of the same symbol costs %u with b* and %u at budget 0, RSV %u", mtr::job_cost(m.b.sz, probe.job.desc, starred),
               mtr::job_cost(m.b.sz, probe.job.desc, own), uint32_t(m.b.cfg[t].rsv)));
  if (push_against_model(m, st, probe, "1-PRB AUTO job beside it")) {
    cues.ul(probe, target, 1, 16 + uint64_t(2 * job.job.y.size()) + 8, 0.5);
  }

  StrobeTimes times;
  times.arm(env, cues, m);
  env.advance_to((n + 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  run_to_end(m, uint64_t(6) * sym);
  env.on_strobe = nullptr;
  m.b.check_completions(t, 20000);
  check_clean(m, t);
  const LlrPacket* p = m.packet_of(t, size_t(job.order));
  if (p) check_box(m, job, est, *p);
}

// THE REVERSE ORDER
// An AUTO bank of slot n + 2 is built at budget 1, and an AUTO UL job of that
// slot is pushed at budget 1 (b* 1). Budget 4 is committed at the strobe of
// slot n + 1, and the EST job of slot n + 3 is pushed while that UL job has
// not bound a bank. The UL job is ahead of it in the queue, so the EST job
// keeps its own budget and its bank holds four ADMM groups. Budget 1 is
// committed at the strobe of slot n + 3, and an UL job of slot n + 4 pushed
// at budget 1 takes b* 4 from the bank's record and binds that bank.
// CNT_AUTO_ADMM and the LLRs of both UL jobs must match the model, and a bank
// of one ADMM group must give other LLRs, or the test could not see the
// difference.
void run_raised(Env& env) {
  Multi m(env);
  const int t = 0;
  const int sym = 3000;
  const int nprb = 16;
  const int iter = 4;
  m.bring_up(1u << t, sym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 1u << mtr::KIND_AUTO;
    c.nprb = nprb;
    c.bundle = mtr::BUN_4;
    c.admm_budget = 1;
    c.auto_thr = 0xFFFFFFFFu;
    c.ul_deadline = uint16_t(2 * sym);
  });
  env.watchdog_cycles = 4 * kHold;
  mtr::Rng rng(env.seed * 37 + 1);
  mtr::AdmitState st;

  const int n = (env.slot() + 1) & 0xFF;
  env.advance_to(n, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  const int s1 = (n + 1) & 0xFF, s2 = (n + 2) & 0xFF, s3 = (n + 3) & 0xFF, s4 = (n + 4) & 0xFF;
  EstJob first = m.make_est(t, s2, kLay, 0xF, 0, nprb, rng, mtr::KIND_AUTO);
  run_est(m, st, t, first);

  std::vector<Stream> jobs;
  jobs.reserve(2);
  jobs.push_back(m.make_ul(t, first, s2, 0, 0, nprb, mtr::MOD_QAM16, rng, iter));
  Stream& early = jobs.back();
  Cues cues;
  if (push_against_model(m, st, early, "AUTO UL job at budget 1")) cues.ul(early, s2, 0, 16, 0.5);
  const int early_key = st.admitted - 1;
  env.note(say("UL job of slot %d pushed at budget 1 with b* %d", s2, st.autos.data_of(early_key)));

  // Budget 4 from the strobe of slot n + 1 on
  m.b.cfg[t].admm_budget = 4;
  m.b.write_config(t);
  env.strobe_in(1);
  env.wait_until([&] { return env.slot() == s1; }, 10, "slot strobe with the raised budget");
  env.strobe_in(kHold);
  if (env.read(tenant_reg(t, kCommit)) & 1) env.fail("COMMIT still set after the slot strobe");

  // The EST job of slot n + 3 behind the unbound UL job
  EstJob second = m.make_est(t, s3, kLay, 0xF, 0, nprb, rng, mtr::KIND_AUTO);
  sync_time(m, st);
  const int est_key = st.admitted;
  if (mtr::validate_push(m.b.sz, second.desc, m.b.cfg[t], m.b.host, st) != mtr::VE_NONE) env.fatal("the model refuses the EST job");
  const int effective = st.autos.est_budget(est_key);
  mtr::TenantCfg built = m.b.cfg[t];
  built.admm_budget = effective;
  const int bank_base = mtr::BankTable::bank_base(m.b.cfg[t], m.banks[t].last);
  second.bank = mtr::est_job(m.b.sz, second.desc, built, second.h, bank_base);
  mtr::TenantCfg at_one = m.b.cfg[t];
  at_one.admm_budget = 1;
  const mtr::Bank narrow = mtr::est_job(m.b.sz, second.desc, at_one, second.h, bank_base);
  env.note(say("EST job of slot %d at budget 4: effective budget %d, %d ADMM groups (%d capped at the early job's b*)", s3,
               effective, admm_groups(second.bank), admm_groups(narrow)));
  if (effective != 4 || admm_groups(second.bank) <= admm_groups(narrow)) {
    env.fail("the model caps the EST job at the b* of the UL job ahead of it");
  }
  m.b.push_ok(t, second.desc);
  m.b.expect_completion(t, mtr::completion_entry(second.desc.tag, mtr::ST_OK, mtr::JOB_EST, second.bank.floored),
                        "second EST job");

  // Slot n + 2: the early job binds the first bank, then the EST job builds the second
  StrobeTimes times;
  times.arm(env, cues, m);
  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(200);
  env.wait_until([&] { return (env.read(tenant_reg(t, kStatus)) >> 10) & 1; }, uint64_t(8) * sym, "second EST job start");
  st.autos.bound(early_key);
  const int claimed = st.autos.est_claimed(est_key, m.banks[t].last);
  if (claimed != effective) env.fail(say("the model gives the EST job %d at its claim and %d at its push", claimed, effective));
  m.b.send_est(t, second);
  m.await_est(t, uint64_t(10) * sym);
  st.autos.est_ended(est_key);
  const int want_total = admm_groups(first.bank) + admm_groups(second.bank);
  if (admm_groups_built(m, t) != want_total) {
    env.fail(say("CNT_AUTO_ADMM %d after the second EST job, the model builds %d (%d with the second capped at 1)",
                 admm_groups_built(m, t), want_total, admm_groups(first.bank) + admm_groups(narrow)));
  }
  env.wait_until(
      [&] {
        m.b.check_packets();
        return m.packet_of(t, size_t(early.order)) != nullptr || env.fail_count() > env.max_failures;
      },
      uint64_t(12) * sym, "packet of the early UL job");

  // Budget 1 from the strobe of slot n + 3 on, then the late job at budget 1
  m.b.cfg[t].admm_budget = 1;
  m.b.write_config(t);
  env.advance_to(s3, 0);
  env.strobe_in(kHold);
  if (env.read(tenant_reg(t, kCommit)) & 1) env.fail("COMMIT still set after the slot strobe");
  jobs.push_back(m.make_ul(t, second, s4, 0, 0, nprb, mtr::MOD_QAM64, rng, iter));
  Stream& late = jobs.back();
  const mtr::UlResult on_narrow = mtr::ul_job(m.b.sz, late.job.desc, m.b.cfg[t], narrow, late.job.y, t);
  if (on_narrow.beats == late.job.expected.beats) env.fail("a bank of one ADMM group gives the same LLRs, the test cannot see it");
  const bool late_in = push_against_model(m, st, late, "AUTO UL job at budget 1 behind the EST job");
  const int late_budget = st.autos.data_of(st.admitted - 1);
  env.note(say("UL job of slot %d pushed at budget 1 with b* %d", s4, late_budget));
  if (late_in && late_budget != effective) env.fail("the model does not take b* of the late job from the EST job's budget");

  // Slot n + 4: the late job binds the second bank, the newer one
  env.advance_to(s3, kSymsPerSlot - 1);
  env.strobe_in(200);
  env.wait_until([&] { return times.of(s4, 0) != 0; }, 400, "strobe of the late job");
  if (late_in) m.schedule(late, env.cycle() + 16, 0.5);
  run_to_end(m, uint64_t(6) * sym);
  env.on_strobe = nullptr;
  m.b.check_completions(t, 20000);
  check_clean(m, t);
  const LlrPacket* p = m.packet_of(t, size_t(early.order));
  if (p) check_box(m, early, first, *p);
  p = m.packet_of(t, size_t(late.order));
  if (p) check_box(m, late, second, *p);
}

// THE CHAIN OF THREE JOBS
// Bank 0 is built for slot n + 1 at budget 1, and two AUTO UL jobs of the
// last two symbols of that slot bind it and get no vectors yet, so that the
// next UL job waits at the head. Their symbols are the last ones because an
// UL job is aborted eight strobes after its own.
// V, an AUTO UL job of slot n + 2 at budget 1 (b* 1), waits behind them.
// Budget 4 is committed at the strobe of slot n + 1 and E, the AUTO EST job of
// slot n + 3, is pushed behind V. Budget 1 is committed at the strobe of slot
// n + 2 and U, an AUTO UL job of slot n + 3, is pushed at budget 1 while V is
// still queued, then the two jobs get their vectors, V binds bank 0 and E
// claims bank 1. U is costed with b* 4, the effective budget of E, and RSV is
// the cost of U and of a 1-PRB probe job at b* 4 less one, so the probe must
// be refused. CNT_AUTO_ADMM, the LLRs of every job and the completion entries
// must match the model with E building four ADMM groups.
// The first run measures how long E takes to start after the holding jobs
// get their vectors. The later runs release the holding jobs first and push
// U so that its csr_sch_push_valid falls lead cycles before the start of E,
// which puts U in admission while V binds and E claims.
struct ChainTiming {
  uint64_t latency = 0;     // cycles from the release of the holding jobs to the start of E
  uint64_t push_delay = 0;  // cycles from the start of a push to its csr_sch_push_valid
};

void run_chain(Env& env, int lead, ChainTiming& timing) {
  Multi m(env);
  const int t = 0;
  const int sym = 3000;
  const int nprb = 16;
  const int iter = 4;
  mtr::Desc u_desc;
  u_desc.type = mtr::JOB_UL;
  u_desc.kind = mtr::KIND_AUTO;
  u_desc.nprb = nprb;
  u_desc.iter = iter;
  mtr::Desc p_desc = u_desc;
  p_desc.nprb = 1;
  mtr::TenantCfg at_four;
  at_four.bundle = mtr::BUN_4;
  at_four.admm_budget = 4;
  mtr::TenantCfg at_one = at_four;
  at_one.admm_budget = 1;
  const uint32_t cost_four = mtr::job_cost(m.b.sz, u_desc, at_four) + mtr::job_cost(m.b.sz, p_desc, at_four);
  const uint32_t cost_one = mtr::job_cost(m.b.sz, u_desc, at_one) + mtr::job_cost(m.b.sz, p_desc, at_one);
  env.note(say("U and the probe cost %u at b* 4 and %u at b* 1", cost_four, cost_one));
  if (cost_one > cost_four - 1) env.fatal("the probe cannot tell b* 4 from b* 1");
  m.bring_up(1u << t, sym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 1u << mtr::KIND_AUTO;
    c.nprb = nprb;
    c.bundle = mtr::BUN_4;
    c.admm_budget = 1;
    c.auto_thr = 0xFFFFFFFFu;
    c.ul_deadline = uint16_t(6 * sym);
    c.rsv = uint16_t(cost_four - 1);
  });
  env.watchdog_cycles = 4 * kHold;
  mtr::Rng rng(env.seed * 41 + 1);
  mtr::AdmitState st;

  const int n = (env.slot() + 1) & 0xFF;
  env.advance_to(n, kSymsPerSlot - 2);
  env.strobe_in(kHold);
  const int s1 = (n + 1) & 0xFF, s2 = (n + 2) & 0xFF, s3 = (n + 3) & 0xFF;
  EstJob first = m.make_est(t, s1, kLay, 0xF, 0, nprb, rng, mtr::KIND_AUTO);
  run_est(m, st, t, first);

  // Two jobs that bind at the last symbol of slot n and get no vectors, then V
  std::vector<Stream> jobs;
  jobs.reserve(5);
  jobs.push_back(m.make_ul(t, first, s1, kSymsPerSlot - 2, 0, 4, mtr::MOD_QPSK, rng, iter));
  Stream& hold_a = jobs.back();
  jobs.push_back(m.make_ul(t, first, s1, kSymsPerSlot - 1, 4, 4, mtr::MOD_QPSK, rng, iter));
  Stream& hold_b = jobs.back();
  jobs.push_back(m.make_ul(t, first, s2, 0, 0, nprb, mtr::MOD_QAM16, rng, iter));
  Stream& v = jobs.back();
  if (!push_against_model(m, st, hold_a, "first holding job") || !push_against_model(m, st, hold_b, "second holding job") ||
      !push_against_model(m, st, v, "V at budget 1")) {
    env.fatal("a job before E is refused");
  }
  const int v_key = st.admitted - 1;
  env.note(say("V of slot %d pushed at budget 1 with b* %d", s2, st.autos.data_of(v_key)));

  // Budget 4 from the strobe of slot n + 1 on, then E
  Cues none;
  StrobeTimes times;
  times.arm(env, none, m);
  env.advance_to(n, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  m.b.cfg[t].admm_budget = 4;
  m.b.write_config(t);
  env.advance_to(s1, 0);
  env.strobe_in(kHold);
  if (env.read(tenant_reg(t, kCommit)) & 1) env.fail("COMMIT still set after the slot strobe");
  EstJob e = m.make_est(t, s3, kLay, 0xF, 0, nprb, rng, mtr::KIND_AUTO);
  sync_time(m, st);
  const int e_key = st.admitted;
  if (mtr::validate_push(m.b.sz, e.desc, m.b.cfg[t], m.b.host, st) != mtr::VE_NONE) env.fatal("the model refuses E");
  const int effective = st.autos.est_budget(e_key);
  mtr::TenantCfg built = m.b.cfg[t];
  built.admm_budget = effective;
  const int bank_base = mtr::BankTable::bank_base(m.b.cfg[t], m.banks[t].last);
  e.bank = mtr::est_job(m.b.sz, e.desc, built, e.h, bank_base);
  built.admm_budget = 1;
  const mtr::Bank narrow = mtr::est_job(m.b.sz, e.desc, built, e.h, bank_base);
  env.note(say("E of slot %d at budget 4: effective budget %d, %d ADMM groups (%d at V's b*)", s3, effective,
               admm_groups(e.bank), admm_groups(narrow)));
  if (effective != 4) env.fail("the model caps E at the b* of V, which is ahead of it");
  m.b.push_ok(t, e.desc);
  m.b.expect_completion(t, mtr::completion_entry(e.desc.tag, mtr::ST_OK, mtr::JOB_EST, e.bank.floored), "E");

  // Budget 1 from the strobe of slot n + 2 on, then U and the probe while V waits
  m.b.cfg[t].admm_budget = 1;
  m.b.write_config(t);
  env.advance_to(s2, 0);
  env.strobe_in(kHold);
  if (env.read(tenant_reg(t, kCommit)) & 1) env.fail("COMMIT still set after the slot strobe");
  jobs.push_back(m.make_ul(t, e, s3, 0, 0, nprb, mtr::MOD_QAM64, rng, iter));
  Stream& u = jobs.back();
  const mtr::UlResult on_narrow = mtr::ul_job(m.b.sz, u.job.desc, m.b.cfg[t], narrow, u.job.y, t);
  if (on_narrow.beats == u.job.expected.beats) env.fail("a bank of one ADMM group gives the same LLRs, the test cannot see it");
  instant_log().env = &env;
  instant_log().seen.clear();

  // Vectors of the holding jobs, before U where U is to meet the bind of V
  uint64_t released = 0;
  auto release = [&] {
    const uint64_t hold_end = m.schedule(hold_a, env.cycle() + 8, 0.5) + 1;
    m.schedule(hold_b, hold_end, 0.5);
    released = env.cycle();
  };
  if (lead >= 0) {
    release();
    const uint64_t push_at = released + timing.latency - timing.push_delay - uint64_t(lead);
    while (env.cycle() < push_at) {
      env.step();
      m.b.check_packets();
    }
  }
  const uint64_t before_u = env.cycle();
  const bool u_in = push_against_model(m, st, u, "U at budget 1");
  const int u_budget = st.autos.data_of(st.admitted - 1);
  env.note(say("U of slot %d pushed at budget 1 with b* %d", s3, u_budget));
  if (!u_in) env.fatal("U is refused");
  if (u_budget != effective) env.fail("the model does not give U the effective budget of E");
  const Instant* u_instant = instant_log().first(kInstantPush, t, before_u);
  const uint64_t u_push = u_instant ? u_instant->cycle : 0;
  jobs.push_back(m.make_ul(t, e, s3, 0, 0, 1, mtr::MOD_QPSK, rng, iter));
  Stream& probe = jobs.back();
  const bool probe_in = push_against_model(m, st, probe, "1-PRB probe beside U");

  // V binds and E claims
  if (lead < 0) release();
  env.wait_until(
      [&] {
        m.b.check_packets();
        return instant_log().first(kInstantEstStart, t, released) != nullptr || env.fail_count() > env.max_failures;
      },
      uint64_t(8) * sym, "start of E");
  const Instant* e_instant = instant_log().first(kInstantEstStart, t, released);
  const uint64_t e_start = e_instant ? e_instant->cycle : 0;
  env.note(say("U pushed in cycle %llu, vectors released in cycle %llu, E started in cycle %llu", (unsigned long long)u_push,
               (unsigned long long)released, (unsigned long long)e_start));
  instant_log().env = nullptr;
  if (lead < 0 && u_push != 0 && e_start > released) {
    timing.latency = e_start - released;
    timing.push_delay = u_push - before_u;
  }
  st.autos.bound(v_key);
  const int claimed = st.autos.est_claimed(e_key, m.banks[t].last);
  if (claimed != effective || claimed > u_budget) {
    env.fail(say("the model gives E %d at its claim, %d at its push and U b* %d", claimed, effective, u_budget));
  }
  m.b.send_est(t, e);

  // V once the first holding job has its packet
  env.wait_until(
      [&] {
        m.b.check_packets();
        return m.packet_of(t, size_t(hold_a.order)) != nullptr || env.fail_count() > env.max_failures;
      },
      uint64_t(8) * sym, "packet of the first holding job");
  m.schedule(v, env.cycle() + 8, 0.5);
  m.await_est(t, uint64_t(10) * sym);
  st.autos.est_ended(e_key);
  const int want_total = admm_groups(first.bank) + admm_groups(e.bank);
  const int built_total = admm_groups_built(m, t);
  if (built_total != want_total) {
    env.fail(say("CNT_AUTO_ADMM %d after E, the model builds %d (%d with E at V's b*)", built_total, want_total,
                 admm_groups(first.bank) + admm_groups(narrow)));
  }

  // U and the probe after the strobe of slot n + 3
  env.wait_until(
      [&] {
        m.b.check_packets();
        return m.packet_of(t, size_t(hold_b.order)) != nullptr || env.fail_count() > env.max_failures;
      },
      uint64_t(8) * sym, "packet of the second holding job");
  env.advance_to(s2, kSymsPerSlot - 1);
  env.strobe_in(200);
  env.wait_until([&] { return times.of(s3, 0) != 0; }, 400, "strobe of U");
  env.wait_until(
      [&] {
        m.b.check_packets();
        return m.packet_of(t, size_t(v.order)) != nullptr || env.fail_count() > env.max_failures;
      },
      uint64_t(8) * sym, "packet of V");
  const uint64_t u_end = m.schedule(u, env.cycle() + 8, 0.5) + 1;
  if (probe_in) m.schedule(probe, u_end, 0.5);
  run_to_end(m, uint64_t(6) * sym);
  env.on_strobe = nullptr;
  m.b.check_completions(t, 20000);
  check_clean(m, t);
  const LlrPacket* p = m.packet_of(t, size_t(v.order));
  if (p) check_box(m, v, first, *p);
  p = m.packet_of(t, size_t(u.order));
  if (p) check_box(m, u, e, *p);
}

void test_auto_budget_lowered(Env& env) {
  run_lowered(env);
  run_raised(env);
  ChainTiming timing;
  run_chain(env, -1, timing);
  if (timing.latency == 0) env.fatal("no start of E measured, the chain cannot be timed against the bind of V");
  env.note(say("E starts %llu cycles after the release, a push reaches csr_sch_push_valid after %llu cycles",
               (unsigned long long)timing.latency, (unsigned long long)timing.push_delay));
  for (int lead : {6, 7, 8, 9, 10}) run_chain(env, lead, timing);
}

// HOLD ITEMS OF FOUR TENANTS
// Four tenants run ADMM (0 and 2) and AUTO (1 and 3) at K of 1 to 8 on
// 2-PRB groups, with UL jobs of one to three PRBs filling each reservation
// in every symbol, and llr_m TREADY low on up to 30% of cycles. Short jobs
// end in drain turns of every tenant, so holds meet in the issue stage: a
// hold moved behind the current item and a later drain chosen into the
// committed position. Every LLR and completion entry is compared with the
// model, with the scheduler checker on.
void test_hold_order(Env& env) {
  Multi m(env);
  const int sym = kFullSize ? 4000 : 3000;
  const int symbols = 4;
  const int carrier = kFullSize ? 16 : 8;
  const int max_slots = 5;
  mtr::Rng rng(env.seed * 0x9E3779B97F4A7C15ull + 5);

  // The AUTO budget scales with the groups of the carrier, so that up to a quarter or a half of an
  // AUTO bank is ADMM at both sizes. One or two of the eight groups at full size left the AUTO
  // tenants few drain turns.
  int budget[kTen];
  for (int t = 0; t < kTen; ++t) budget[t] = (1 + int(rng.below(2))) * carrier / 8;
  m.bring_up(0xF, sym, [&](int t, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = carrier;
    c.bundle = mtr::BUN_2;
    c.rsv = uint16_t(sym / kTen);
    c.rate = 24;
    c.admm_budget = t % 2 ? budget[t] : 0;
    c.auto_thr = 0xFFFFFFFFu;
    c.ul_deadline = uint16_t(2 * sym);
    c.fbud = 80;
  });
  env.watchdog_cycles = 20 * sym;
  m.several_per_symbol = true;
  const double stall = 0.3 * rng.uniform();
  env.sink.stall_prob = stall;

  // Whether two drain turns meet depends on the drawn jobs, so a slot that shows no meeting is
  // followed by another slot of fresh jobs, up to max_slots. Banks and jobs of every slot are kept,
  // because the bench holds pointers to them.
  std::vector<mtr::AdmitState> st(kTen);
  std::vector<std::vector<EstJob>> est_of_slot(static_cast<size_t>(max_slots));
  std::vector<std::vector<Stream>> jobs_of_slot(static_cast<size_t>(max_slots));
  int turns = 0, met = 0, slots = 0;
  while (slots < max_slots && met == 0 && env.fail_count() == 0) {
    const int s1 = (env.slot() + 1) & 0xFF;
    std::vector<EstJob>& est = est_of_slot[size_t(slots)];
    std::vector<Stream>& jobs = jobs_of_slot[size_t(slots)];
    ++slots;

    // Banks
    est.reserve(kTen);
    for (int t = 0; t < kTen; ++t) {
      est.push_back(m.make_est(t, s1, kLay, 0xF, 0, carrier, rng, t % 2 ? mtr::KIND_AUTO : mtr::KIND_ADMM));
      sync_time(m, st[size_t(t)]);
      const int key = st[size_t(t)].admitted;
      if (mtr::validate_push(m.b.sz, est.back().desc, m.b.cfg[t], m.b.host, st[size_t(t)]) != mtr::VE_NONE)
        env.fatal("the model refuses an EST job");
      st[size_t(t)].autos.est_claimed(key, m.banks[t].last);
    }
    for (int t = 0; t < kTen; ++t) m.start_est(t, est[size_t(t)], true);
    std::vector<std::pair<int, EstJob*>> done;
    for (int t = 0; t < kTen; ++t) done.push_back({t, &est[size_t(t)]});
    m.finish_est(done, 400000);
    int first_key[kTen];
    for (int t = 0; t < kTen; ++t) {
      st[size_t(t)].autos.est_ended(st[size_t(t)].admitted - 1);
      st[size_t(t)].queued = 0;
      st[size_t(t)].unpopped = 0;
      first_key[t] = st[size_t(t)].admitted;
    }

    // Jobs of every symbol while the model admits them, at most 15 per tenant
    jobs.reserve(size_t(kTen * 16));
    std::vector<std::vector<Stream*>> queue(static_cast<size_t>(kTen));
    int count[kTen] = {0, 0, 0, 0};
    for (int k = 0; k < symbols; ++k) {
      for (int t = 0; t < kTen; ++t) {
        for (int tries = 0; tries < 4 && count[t] < 15; ++tries) {
          const int nprb = 1 + int(rng.below(3));
          const int prb0 = int(rng.below(uint32_t(carrier - nprb + 1)));
          const int iter = 1 + int(rng.below(8));
          Stream s = m.make_ul(t, est[size_t(t)], s1, k, prb0, nprb, int(rng.below(4)), rng, iter);
          sync_time(m, st[size_t(t)]);
          mtr::AdmitState trial = st[size_t(t)];
          if (mtr::validate_push(m.b.sz, s.job.desc, m.b.cfg[t], m.b.host, trial) != mtr::VE_NONE) continue;
          jobs.push_back(s);
          if (push_against_model(m, st[size_t(t)], jobs.back(), jobs.back().name)) queue[size_t(t)].push_back(&jobs.back());
          ++count[t];
        }
      }
    }
    env.note(say("slot %d: jobs per tenant %d, %d, %d, %d; AUTO budgets %d and %d; llr_m TREADY low on %.0f%% of cycles", s1,
                 count[0], count[1], count[2], count[3], budget[1], budget[3], 100.0 * stall));

    // A job's vectors are taken only once it is bound, and at most two UL jobs of a tenant are, so
    // each job sends from its strobe, after the tenant's job before it, once the job two ahead of it
    // has its packet.
    Cues none;
    StrobeTimes times;
    times.arm(env, none, m);
    start_logs(env);
    env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
    env.strobe_in(200);
    const uint64_t end = env.cycle() + uint64_t(symbols + 4) * sym;
    size_t next[kTen] = {0, 0, 0, 0};
    uint64_t free_at[kTen] = {0, 0, 0, 0};
    while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
      for (int t = 0; t < kTen; ++t) {
        const std::vector<Stream*>& q = queue[size_t(t)];
        if (next[t] >= q.size()) continue;
        Stream* s = q[next[t]];
        const uint64_t strobe = times.of(s1, s->job.desc.sym);
        if (strobe == 0) continue;
        if (next[t] >= 2 && m.packet_of(t, size_t(q[next[t] - 2]->order)) == nullptr) continue;
        const uint64_t at = std::max(std::max(env.cycle() + 8, free_at[t]), strobe + 16 + uint64_t(5 * t));
        free_at[t] = m.schedule(*s, at, 0.5) + 1;
        ++next[t];
      }
      env.step();
      m.b.check_packets();
    }
    m.b.drain(2000);
    env.on_strobe = nullptr;
    for (int t = 0; t < kTen; ++t) {
      m.b.check_completions(t, 20000);
      check_clean(m, t);
      for (int key = first_key[t]; key < st[size_t(t)].admitted; ++key) st[size_t(t)].autos.bound(key);
    }

    // Drain turns chosen while another tenant's turn of L slots may still be pending, that is
    // within L + BATCH_HOLD cycles of its choice
    const Choice* last = nullptr;
    for (const Choice& c : choice_log().choices) {
      if (!c.drain) continue;
      ++turns;
      if (last && c.tenant != last->tenant && c.cycle - last->cycle <= uint64_t(last->cost + mtr::batch_hold(m.b.sz))) ++met;
      last = &c;
    }
    stop_logs();
  }
  env.note("MEASURE " + env.test_name + say(": %d drain turns, %d chosen while another tenant's turn may be pending, %d slots",
                                            turns, met, slots));
  if (met == 0) env.fail("no drain turn was chosen while another tenant's turn was pending, the test shows nothing");
}

// TWO ADMM CARRIERS AT LOW K
// Two tenants each run an ADMM carrier over the whole band, K = 2 on 273 PRBs
// at full size and K = 1 on 160 PRBs at 8 antennas and 4 layers, where half of
// a tenant's coefficient memory holds ten ADMM groups of 16 PRBs. The
// full-size groups are 8 PRBs, because a bank of 4-PRB ADMM groups does not
// fit half of a tenant's memory, and the batches and the cost are the same.
// Each tenant reserves the model's cost of its job. SYM_CYCLES is 11,400 at
// full size, and at the layout size both reservations plus the array time
// that the reserved-share bound leaves uncharged, so the bound gives each
// tenant its reservation in every interval at either size. RATE is the
// largest that passes the share check with a ring peak bound inside a
// tenant's half of the ingress ring (+rate overrides it). Every symbol of a
// slot has a job of each tenant, its vectors at RATE from the strobe, and
// llr_m is never stalled. Every job must end OK with the model's LLRs and
// its last LLR inside its interval, the entries in tenant order.
void test_admm_two_carriers(Env& env) {
  Multi m(env);
  const mtr::Sizes& sz = m.b.sz;
  const int symbols = std::min(env.plusarg("symbols", kSymsPerSlot), kSymsPerSlot);
  const int iter = kFullSize ? 2 : 1;
  const int prbs = kFullSize ? 273 : 160;
  mtr::TenantCfg carrier;
  carrier.nprb = prbs;
  carrier.bundle = kFullSize ? mtr::BUN_8 : mtr::BUN_16;
  carrier.kinds = 0xF;
  mtr::Desc job;
  job.type = mtr::JOB_UL;
  job.nprb = prbs;
  job.layers = kLay;
  job.kind = mtr::KIND_ADMM;
  job.iter = iter;
  const uint32_t cost = mtr::job_cost(sz, job, carrier);
  const uint32_t uncharged = mtr::uncharged_bound(sz, true);
  const int sym = kFullSize ? 11400 : int(2 * cost + uncharged);
  if (2 * cost + uncharged > uint32_t(sym)) {
    env.fail(say("two reservations of %u and %u uncharged cycles exceed SYM_CYCLES %d", cost, uncharged, sym));
  }

  // Largest RATE that the share check and the ring bound allow
  const int ring = sz.aing_depth() / 2;
  int rate = 0;
  mtr::RingRow row;
  for (int r = 1; r < 256; ++r) {
    std::vector<mtr::TenantLoad> mix(2);
    for (mtr::TenantLoad& load : mix) {
      load.job = job;
      load.cfg = carrier;
      load.cfg.rsv = uint16_t(cost);
      load.cfg.rate = r;
    }
    const mtr::RingRow next = mtr::ring_row(sz, mix, sym);
    if (!next.admitted || !next.share_ok || next.peak[0] > ring) break;
    rate = r;
    row = next;
  }
  if (rate == 0) env.fatal("no RATE passes the share check with a ring peak bound inside the ring");
  env.note(say("ADMM carrier of %d PRBs at K = %d costs %u (drain term %u), quantum %d, RATE up to %d with a ring peak "
               "bound of %d in %d entries, SYM_CYCLES %d",
               prbs, iter, cost, mtr::drain_term(sz, job, carrier), row.quanta[0], rate, row.peak[0], ring, sym));
  rate = env.plusarg("rate", rate);
  const double arrival = double(rate) / 256.0;
  env.note(say("vectors at RATE %d, %.3f per cycle per tenant", rate, arrival));

  m.bring_up(0x3, sym, [&](int, mtr::TenantCfg& c) {
    c.nprb = prbs;
    c.bundle = carrier.bundle;
    c.kinds = 0xF;
    c.rsv = uint16_t(cost);
    c.rate = rate;
    c.ul_deadline = uint16_t(sym - 1);
  });
  env.watchdog_cycles = uint64_t(4) * uint64_t(sym);
  env.max_failures = 200;
  const int s1 = (env.slot() + 1) & 0xFF;
  std::vector<mtr::Rng> rng;
  for (int t = 0; t < 2; ++t) rng.emplace_back(env.seed * 65537ull + uint64_t(t));
  std::vector<EstJob> est;
  for (int t = 0; t < 2; ++t) est.push_back(m.make_est(t, s1, kLay, 0xF, 0, prbs, rng[size_t(t)], mtr::KIND_ADMM));
  for (int t = 0; t < 2; ++t) m.start_est(t, est[size_t(t)], true);
  m.finish_est({{0, &est[0]}, {1, &est[1]}}, 400000);

  std::vector<Stream> jobs;
  jobs.reserve(size_t(2 * symbols));
  Cues cues;
  for (int k = 0; k < symbols; ++k) {
    for (int t = 0; t < 2; ++t) {
      jobs.push_back(m.make_ul(t, est[size_t(t)], s1, k, 0, prbs, mtr::MOD_QAM256, rng[size_t(t)], iter));
      cues.ul(jobs.back(), s1, k, uint64_t(16 + t), arrival);
    }
  }
  for (Stream& s : jobs) expect_and_push(m, s);
  StrobeTimes times;
  times.arm(env, cues, m);
  ring_levels().clear_peaks();
  start_logs(env);
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  run_to_end(m, uint64_t(symbols + 3) * uint64_t(sym));
  env.on_strobe = nullptr;
  stop_logs();
  for (int t = 0; t < 2; ++t) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }

  // Spacing of consecutive ADMM batch starts after a full batch, against its charge
  std::vector<std::string> problems;
  const std::vector<AdmmBatch> batches = admm_batches(drain_log(), mtr::tiles(sz), &problems);
  for (const std::string& text : problems) env.fail("drain probe: " + text);
  std::vector<int64_t> gaps;
  for (size_t k = 1; k < batches.size(); ++k) {
    if (batches[k - 1].nvec == 48 && batches[k - 1].start && batches[k].start) {
      gaps.push_back(int64_t(batches[k].start) - int64_t(batches[k - 1].start));
    }
  }
  std::sort(gaps.begin(), gaps.end());
  const uint32_t charge = mtr::batch_cost(sz, mtr::KIND_ADMM, 48, iter);
  if (!gaps.empty()) {
    env.note("MEASURE " + env.test_name +
             say(": %zu ADMM batches, the start after a 48-vector batch follows it by %lld to %lld cycles (median %lld) "
                 "against a charge of %u",
                 batches.size(), (long long)gaps.front(), (long long)gaps.back(), (long long)gaps[gaps.size() / 2], charge));
  }

  // Every job OK with its last LLR inside its interval, and the ADMM box
  std::vector<Stream*> all;
  for (Stream& s : jobs) all.push_back(&s);
  const int late = check_in_interval(m, all, times, sym);
  int deadline = 0;
  int64_t latest = 0;
  for (const Stream& s : jobs) {
    const LlrPacket* p = m.packet_of(s.tenant, size_t(s.order));
    if (p == nullptr) continue;
    deadline += p->status == mtr::ST_DEADLINE ? 1 : 0;
    latest = std::max(latest, int64_t(p->last_cycle) - int64_t(times.of(s.job.desc.slot, s.job.desc.sym)));
    if (p->status == mtr::ST_OK) check_box(m, s, est[size_t(s.tenant)], *p);
  }
  env.note("MEASURE " + env.test_name +
           say(": %d of %zu jobs late or not OK, %d ended DEADLINE, the latest last LLR %lld cycles after its strobe "
               "(interval %d)",
               late, jobs.size(), deadline, (long long)latest, sym));
  check_drain_ring_peaks(env, m.b, rings_of(m.b, 0x3), 0x3, 0x3, {jobs[0].job.desc, jobs[1].job.desc});
}


// TILE SHADOW SETS
// The tile shadow sets as the array log shows them. The prefetch of an ADMM record fills one, a
// tile op with the first flag frees the oldest, and a drop of an ADMM record that is still in the
// full shadow set frees the newest.
struct TileSets {
  std::deque<int> loaded;      // tenant of every full tile shadow set, oldest first
  int pf_tenant = -1;          // tenant of the prefetch in flight
  uint64_t accept_cycle = 0;   // cycle of its accept
  int shadow_kind = -1;        // kind of the record in the full shadow set, -1 while it is free
  int shadow_tenant = -1;
  int most = 0;                // most tile shadow sets full at once
  int pairs[kTen][kTen] = {};  // ADMM loads behind a full set of another tenant, [older][newer]
  size_t next = 0;             // next event of the array log
  std::vector<std::string> problems;

  void apply(const ArrayEvent& e) {
    if (e.tile_first) {
      if (loaded.empty()) {
        problems.push_back(say("first tile op at cycle %llu with no tile shadow set full", (unsigned long long)e.cycle));
      } else {
        loaded.pop_front();
      }
    }
    if (e.op_first) shadow_kind = -1;
    if (e.pf_kind >= 0) {
      shadow_kind = e.pf_kind;
      shadow_tenant = pf_tenant;
      if (e.pf_kind == mtr::KIND_ADMM && pf_tenant >= 0) {
        if (loaded.size() == 1 && loaded.front() != pf_tenant) ++pairs[loaded.front()][pf_tenant];
        loaded.push_back(pf_tenant);
        most = std::max(most, int(loaded.size()));
        if (loaded.size() > 2) {
          problems.push_back(say("ADMM record loaded at cycle %llu with both tile shadow sets full", (unsigned long long)e.cycle));
        }
      }
    }
    if (e.pf_drop) {
      if (shadow_kind == mtr::KIND_ADMM) {
        if (loaded.empty()) {
          problems.push_back(say("drop of an ADMM record at cycle %llu with no tile shadow set full", (unsigned long long)e.cycle));
        } else {
          loaded.pop_back();
        }
      }
      shadow_kind = -1;
    }
    if (e.pf_tenant >= 0) {
      pf_tenant = e.pf_tenant;
      accept_cycle = e.cycle;
    }
  }
  void update() {
    const std::vector<ArrayEvent>& events = array_log().events;
    while (next < events.size()) apply(events[next++]);
  }
  // State before cycle c, from a fresh replay of the log.
  static TileSets before(uint64_t c) {
    TileSets sets;
    for (const ArrayEvent& e : array_log().events) {
      if (e.cycle >= c) break;
      sets.apply(e);
    }
    return sets;
  }
  int cross() const {
    int n = 0;
    for (int a = 0; a < kTen; ++a) {
      for (int b = 0; b < kTen; ++b) n += a != b ? pairs[a][b] : 0;
    }
    return n;
  }
};

// Two ADMM tenants on 4-PRB groups with their own channels, K = 1 for tenant 0 and K = 8 for
// tenant 1, each with RSV half of SYM_CYCLES.
constexpr int kTileCarrier = 16;
constexpr int kTileIter[2] = {1, 8};

void tile_bring_up(Multi& m, int sym) {
  m.bring_up(0x3, sym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 1u << mtr::KIND_ADMM;
    c.nprb = kTileCarrier;
    c.bundle = mtr::BUN_4;
    c.rsv = uint16_t(sym / 2);
    c.rate = 24;
    c.ul_deadline = uint16_t(2 * sym);
    c.fbud = 80;
  });
  m.env.watchdog_cycles = 20 * uint64_t(sym);
  m.several_per_symbol = true;
}

// Jobs of both tenants in every symbol while the model admits them, at most per_tenant each.
// Their shapes give batches of 12, 24 and 48 vectors, and a 5-PRB job from PRB 3 has a short
// batch ahead of a long one.
void tile_jobs(Multi& m, const std::vector<EstJob>& est, int s1, int symbols, int per_tenant, mtr::Rng& rng,
               std::vector<Stream>& jobs, std::vector<std::vector<Stream*>>& queue) {
  struct Shape {
    int prb0, nprb;
  };
  const Shape shapes[] = {{0, 4}, {5, 1}, {3, 5}, {8, 8}, {12, 2}, {4, 4}, {9, 1}, {0, 16}};
  std::vector<mtr::AdmitState> st(2);
  for (mtr::AdmitState& a : st) sync_time(m, a);
  jobs.reserve(size_t(2 * per_tenant));
  queue.assign(2, {});
  int count[2] = {0, 0};
  for (int k = 0; k < symbols; ++k) {
    for (int t = 0; t < 2; ++t) {
      for (int tries = 0; tries < 6 && count[t] < per_tenant; ++tries) {
        const Shape& shape = shapes[rng.below(sizeof(shapes) / sizeof(shapes[0]))];
        Stream s = m.make_ul(t, est[size_t(t)], s1, k, shape.prb0, shape.nprb, int(rng.below(4)), rng, kTileIter[t]);
        sync_time(m, st[size_t(t)]);
        mtr::AdmitState trial = st[size_t(t)];
        if (mtr::validate_push(m.b.sz, s.job.desc, m.b.cfg[t], m.b.host, trial) != mtr::VE_NONE) continue;
        jobs.push_back(s);
        if (push_against_model(m, st[size_t(t)], jobs.back(), jobs.back().name)) queue[size_t(t)].push_back(&jobs.back());
        ++count[t];
      }
    }
  }
  m.env.note(say("jobs: %d of tenant 0 at K = %d, %d of tenant 1 at K = %d", count[0], kTileIter[0], count[1], kTileIter[1]));
}

// Each job sends at one vector per cycle from its strobe, after the tenant's job before it, once
// the job two ahead of it has its packet (a job's vectors are taken only once it is bound).
struct TileFeed {
  size_t next[2] = {0, 0};
  uint64_t free_at[2] = {0, 0};
  bool stopped[2] = {false, false};
  void step(Multi& m, const std::vector<std::vector<Stream*>>& queue, const StrobeTimes& times, int s1) {
    for (int t = 0; t < 2; ++t) {
      const std::vector<Stream*>& q = queue[size_t(t)];
      if (stopped[t] || next[t] >= q.size()) continue;
      Stream* s = q[next[t]];
      const uint64_t strobe = times.of(s1, s->job.desc.sym);
      if (strobe == 0) continue;
      if (next[t] >= 2 && m.packet_of(t, size_t(q[next[t] - 2]->order)) == nullptr) continue;
      const uint64_t at = std::max(std::max(m.env.cycle() + 8, free_at[t]), strobe + 16 + uint64_t(3 * t));
      free_at[t] = m.schedule(*s, at, 1.0) + 1;
      ++next[t];
    }
  }
};

int first_of_kind(const std::vector<DrainEvent>& events, int kind, int tenant, uint64_t from) {
  for (size_t k = 0; k < events.size(); ++k) {
    if (events[k].kind == kind && events[k].tenant == tenant && events[k].cycle >= from) return int(k);
  }
  return -1;
}

// SOFT RESET WITH BOTH TILE SHADOW SETS FULL
// The same two tenants run again, and tenant R is soft reset while both tile shadow sets hold, or
// are about to hold, R's record and the other tenant's record N. With older set, R's record is
// the older one and its batch has started, so the reset cancels the batch before its first tile
// op, and its dummy first tile op must free R's set and leave N's to N's own first tile op. The
// reset is written in the first cycle that shows both sets full, and the pulse must still find
// them so. Otherwise the reset is written at the accept of R's prefetch behind N's full set, so
// that R's record arrives in the second set and is dropped, which must free R's set and not N's.
// The drop must find both sets full. N's jobs run on after the reset, so a set that stays full
// stops them, and every LLR of N must match the model.
void run_tile_reset(Env& env, int r, bool older) {
  const int n = 1 - r;
  const std::string what = say("soft reset of tenant %d with its record the %s of both full tile shadow sets", r,
                               older ? "older" : "newer");
  Multi m(env);
  const int sym = kFullSize ? 4000 : 3000;
  tile_bring_up(m, sym);
  mtr::Rng rng(env.seed * 0x9E3779B97F4A7C15ull + (older ? 11 : 13));
  const int s1 = (env.slot() + 1) & 0xFF;
  std::vector<EstJob> est;
  for (int t = 0; t < 2; ++t) est.push_back(m.make_est(t, s1, kLay, 0xF, 0, kTileCarrier, rng, mtr::KIND_ADMM));
  for (int t = 0; t < 2; ++t) m.start_est(t, est[size_t(t)], true);
  m.finish_est({{0, &est[0]}, {1, &est[1]}}, 400000);
  std::vector<Stream> jobs;
  std::vector<std::vector<Stream*>> queue;
  tile_jobs(m, est, s1, 3, 10, rng, jobs, queue);

  Cues none;
  StrobeTimes times;
  times.arm(env, none, m);
  start_logs(env);
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  TileFeed feed;
  TileSets sets;
  uint64_t written = 0;
  const uint64_t end = env.cycle() + uint64_t(6) * uint64_t(sym);
  while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
    feed.step(m, queue, times, s1);
    env.step();
    m.b.check_packets();
    sets.update();
    if (written) continue;
    const bool hit = older ? sets.loaded.size() == 2 && sets.loaded[0] == r && sets.loaded[1] == n
                           : sets.loaded.size() == 1 && sets.loaded[0] == n && sets.pf_tenant == r &&
                                 sets.accept_cycle + 2 >= env.cycle();
    if (!hit) continue;
    m.b.scored[r] = false;
    m.b.expected[r].clear();
    m.b.completions[r].clear();
    feed.stopped[r] = true;
    env.ant.flush_tenant(r);
    written = env.cycle();
    env.write(kHostTenRst, 1u << r);
  }
  m.b.drain(4000);
  env.on_strobe = nullptr;
  stop_logs();
  const std::vector<DrainEvent>& drain = drain_log().events;
  if (!written) {
    env.fail(what + ": both tile shadow sets were never full with the records wanted, the case did not occur");
    return;
  }
  env.wait_until([&] { return ((env.read(kHostTenRst) >> r) & 1) == 0; }, 200, "end of the soft reset");
  m.pop_all(r);
  m.b.check_completions(n, 20000);
  check_clean(m, n);
  for (const Stream& s : jobs) {
    if (s.tenant != n) continue;
    const LlrPacket* p = m.packet_of(n, size_t(s.order));
    if (p) check_box(m, s, est[size_t(n)], *p);
  }

  // The pulse must find both sets full as wanted
  const int pulse_at = first_of_kind(drain, kDrainReset, r, written);
  if (pulse_at < 0) {
    env.fail(what + ": no csr_ten_rst of the tenant after the HOST_TEN_RST write");
    return;
  }
  const uint64_t pulse = drain[size_t(pulse_at)].cycle;
  uint64_t drop = 0;
  for (const ArrayEvent& e : array_log().events) {
    if (e.pf_drop && e.cycle >= pulse) {
      drop = e.cycle;
      break;
    }
  }
  const TileSets at = TileSets::before(older ? pulse : drop);
  const bool kept = at.loaded.size() == 2 && (older ? at.loaded[0] == r && at.loaded[1] == n
                                                    : drop && at.loaded[0] == n && at.loaded[1] == r &&
                                                          at.shadow_kind == mtr::KIND_ADMM && at.shadow_tenant == r);
  std::vector<std::string> problems;
  const std::vector<AdmmBatch> batches = admm_batches(drain_log(), mtr::tiles(m.b.sz), &problems);
  for (const std::string& text : problems) env.fail(what + ": drain probe: " + text);
  int cancelled = 0, n_after = 0;
  for (const AdmmBatch& b : batches) {
    if (b.tenant == r && b.dropped && b.first_tile >= pulse && b.tile_ops == 1) ++cancelled;
    if (b.tenant == n && b.start > pulse) ++n_after;
  }
  env.note("MEASURE " + env.test_name +
           say(": %s, write at cycle %llu, pulse at %llu, first drop after it at %llu; both sets %s; %d cancelled batches "
               "with one dummy tile op; %d batches of tenant %d after the reset",
               what.c_str(), (unsigned long long)written, (unsigned long long)pulse, (unsigned long long)drop,
               kept ? "full as wanted" : "not full as wanted", cancelled, n_after, n));
  if (!kept) {
    env.fail(what + (older ? ": the tile shadow sets changed between the write and the pulse"
                           : ": the tenant's record was not dropped with both sets full") + ", the case did not occur");
  }
  if (older && cancelled == 0) env.fail(what + ": no batch of the tenant ended with its dummy first tile op after the pulse");
  if (n_after == 0) env.fail(what + say(": tenant %d started no ADMM batch after the reset, the test shows nothing", n));
}

// TWO ADMM RECORDS AHEAD OF A FIRST TILE OP
// Tenants 0 and 1 run ADMM at K = 1 and K = 8 on their own channels, with jobs of one to sixteen
// PRBs on 4-PRB groups, so that batches of 12 to 48 vectors of both tenants interleave. Every job
// sends at one vector per cycle, so the next ADMM record is prefetched while the one before it
// waits for its first tile op. The array log must show both tile shadow sets full at once with
// records of both tenants, in both orders, and every LLR must match the model. Then each tenant in
// turn is soft reset with both sets full (run_tile_reset), once as the older record and once as
// the newer.
void test_admm_tile_order(Env& env) {
  {
    Multi m(env);
    const int sym = kFullSize ? 4000 : 3000;
    tile_bring_up(m, sym);
    mtr::Rng rng(env.seed * 0x9E3779B97F4A7C15ull + 7);
    const int s1 = (env.slot() + 1) & 0xFF;
    std::vector<EstJob> est;
    for (int t = 0; t < 2; ++t) est.push_back(m.make_est(t, s1, kLay, 0xF, 0, kTileCarrier, rng, mtr::KIND_ADMM));
    if (est[0].bank.words == est[1].bank.words) env.fatal("the two tenants' banks are the same, a swapped set would not show");
    for (int t = 0; t < 2; ++t) m.start_est(t, est[size_t(t)], true);
    m.finish_est({{0, &est[0]}, {1, &est[1]}}, 400000);
    std::vector<Stream> jobs;
    std::vector<std::vector<Stream*>> queue;
    tile_jobs(m, est, s1, 4, 14, rng, jobs, queue);

    Cues none;
    StrobeTimes times;
    times.arm(env, none, m);
    start_logs(env);
    env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
    env.strobe_in(200);
    TileFeed feed;
    const uint64_t end = env.cycle() + uint64_t(8) * uint64_t(sym);
    while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
      feed.step(m, queue, times, s1);
      env.step();
      m.b.check_packets();
    }
    m.b.drain(4000);
    env.on_strobe = nullptr;
    for (int t = 0; t < 2; ++t) {
      m.b.check_completions(t, 20000);
      check_clean(m, t);
    }
    for (const Stream& s : jobs) {
      const LlrPacket* p = m.packet_of(s.tenant, size_t(s.order));
      if (p) check_box(m, s, est[size_t(s.tenant)], *p);
    }
    TileSets sets;
    sets.update();
    std::vector<std::string> problems;
    const std::vector<AdmmBatch> batches = admm_batches(drain_log(), mtr::tiles(m.b.sz), &problems);
    stop_logs();
    for (const std::string& text : sets.problems) env.fail("tile shadow sets: " + text);
    for (const std::string& text : problems) env.fail("drain probe: " + text);
    env.note("MEASURE " + env.test_name +
             say(": %zu ADMM batches, at most %d tile shadow sets full at once, %d loads of tenant 1 behind tenant 0's "
                 "set and %d of tenant 0 behind tenant 1's",
                 batches.size(), sets.most, sets.pairs[0][1], sets.pairs[1][0]));
    if (sets.most < 2) env.fail("no ADMM record was loaded before the older record's first tile op, the case did not occur");
    if (sets.pairs[0][1] == 0 || sets.pairs[1][0] == 0) {
      env.fail("both tile shadow sets were not full with the two tenants' records in both orders");
    }
  }
  run_tile_reset(env, 0, true);
  run_tile_reset(env, 1, true);
  run_tile_reset(env, 0, false);
}

// ADMM BATCH SPACING AT LOW K
// One tenant runs an ADMM carrier of 273 PRBs on 8-PRB groups at 16 layers, one job at K = 2 in
// symbol 0 and one at K = 1 in symbol 1, with RSV the larger job cost. Its antenna ring is kept
// near two batches and a half, so that its next batch always has its vectors. A batch of an
// ADMM bank is then ready once a slot of the tenant is free and the tenant's last batch has had
// its first tile op, and the cost section gives the spacing from there. Batch b + 1 must have its
// first op by the latest of
// * batch b's first op plus max(v, SPAN),
// * the last final vector of the batch that held b + 1's slot before, plus P_A + 7 (the slot is
//   idle in the next cycle, the choice and the accept follow, and the first op W + 5 cycles
//   after the accept), and
// * batch b's first tile op plus P_A + 6 (the wait is low in that cycle, the choice and the
//   accept follow, then W + 5 cycles and no fewer than DM_FIRST),
// each plus the tile ops, the drain turns and two cycles per strobe from its start to b + 1's
// first op, because a tile op or a turn takes the array cycle before any full op. The third term
// counts tile ops only from its own earliest first op on, because the choice and the prefetch
// before it leave the array to batch b's tile ops. A design that ends the wait one tile op later
// then fails, at K = 1 in every batch.
// The time from each job's first vector to its last LLR is measured against its cost.
void test_admm_k1_gap(Env& env) {
  Multi m(env);
  const mtr::Sizes& sz = m.b.sz;
  const int t = 0;
  const int sym = 11400;
  const int prbs = kFullSize ? 273 : 64;
  const int iters[2] = {2, 1};
  mtr::TenantCfg carrier;
  carrier.nprb = prbs;
  carrier.bundle = mtr::BUN_8;
  mtr::Desc like;
  like.type = mtr::JOB_UL;
  like.nprb = prbs;
  like.layers = kLay;
  like.kind = mtr::KIND_ADMM;
  uint32_t rsv = 0;
  for (int iter : iters) {
    like.iter = iter;
    rsv = std::max(rsv, mtr::job_cost(sz, like, carrier));
  }
  m.bring_up(1u << t, sym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 1u << mtr::KIND_ADMM;
    c.nprb = prbs;
    c.bundle = carrier.bundle;
    c.rsv = uint16_t(rsv);
    c.ul_deadline = uint16_t(sym - 1);
  });
  env.watchdog_cycles = 4 * uint64_t(sym);
  mtr::Rng rng(env.seed * 0x2545F4914F6CDD1Dull + 3);
  const int s1 = (env.slot() + 1) & 0xFF;
  EstJob est = m.make_est(t, s1, kLay, 0xF, 0, prbs, rng, mtr::KIND_ADMM);
  m.start_est(t, est, true);
  m.finish_est({{t, &est}}, 400000);

  std::vector<Stream> jobs;
  jobs.reserve(2);
  for (int k = 0; k < 2; ++k) jobs.push_back(m.make_ul(t, est, s1, k, 0, prbs, mtr::MOD_QAM16, rng, iters[k]));
  mtr::AdmitState st;
  std::vector<int> jids;
  for (Stream& s : jobs) {
    jids.push_back(m.b.admitted[t] % 16);
    if (!push_against_model(m, st, s, s.name)) env.fatal(s.name + ": refused");
  }

  const int span = mtr::span_cycles(sz);
  const int slot_lag = mtr::prefetch_cycles(sz, mtr::KIND_ADMM) + 7;
  const int record_words = mtr::prefetch_cycles(sz, mtr::KIND_ADMM) - 1;
  const int tile_lag = 2 + std::max(record_words + 5, sz.lay / 2 + 9);
  StrobeTimes times;
  Cues none;
  times.arm(env, none, m);
  std::vector<uint64_t> strobes;
  auto timed = env.on_strobe;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    strobes.push_back(cycle);
    timed(slot, symbol, cycle);
  };
  start_logs(env);
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);

  // One feeder per job, each from its own strobe, so that each job has the array to itself
  std::vector<Feeder> feeds(jobs.size(), Feeder(m));
  for (size_t k = 0; k < jobs.size(); ++k) feeds[k].add(&jobs[k]);
  std::vector<bool> armed(jobs.size(), false);
  const uint64_t end = env.cycle() + uint64_t(4) * uint64_t(sym);
  while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
    for (size_t k = 0; k < jobs.size(); ++k) {
      if (!armed[k] && times.of(s1, int(k)) != 0) {
        feeds[k].set_target(t, 2 * mtr::batch_hold(sz) + 24, times.of(s1, int(k)) + 16);
        armed[k] = true;
      }
      feeds[k].step();
    }
    env.step();
    m.b.check_packets();
  }
  m.b.drain(4000);
  env.on_strobe = nullptr;
  stop_logs();
  m.b.check_completions(t, 20000);
  check_clean(m, t);

  std::vector<std::string> problems;
  const std::vector<AdmmBatch> batches = admm_batches(drain_log(), mtr::tiles(sz), &problems);
  for (const std::string& text : problems) env.fail("drain probe: " + text);
  const std::vector<ArrayEvent>& events = array_log().events;

  // First tile ops in start order, one for every started batch
  std::vector<uint64_t> tile_firsts;
  for (const ArrayEvent& e : events) {
    if (e.tile && e.tile_first) tile_firsts.push_back(e.cycle);
  }
  if (tile_firsts.size() != batches.size()) {
    env.fail(say("array probe: %zu first tile ops for %zu started ADMM batches", tile_firsts.size(), batches.size()));
  }

  for (size_t k = 0; k < jobs.size(); ++k) {
    const Stream& s = jobs[k];
    const LlrPacket* p = m.packet_of(t, size_t(s.order));
    if (p == nullptr || s.accepted.size() != s.job.y.size()) {
      env.fail(s.name + ": no packet, or not every vector accepted");
      continue;
    }
    check_box(m, s, est, *p);
    std::vector<size_t> own;
    for (size_t b = 0; b < batches.size(); ++b) {
      const AdmmBatch& ab = batches[b];
      if (ab.tenant == t && ab.jid == jids[k] && ab.start >= s.accepted.front() && ab.start <= p->last_cycle) own.push_back(b);
    }
    const std::vector<int> sizes = mtr::job_batches(s.job.desc, m.b.cfg[t]);
    if (own.size() != sizes.size()) {
      env.fail(s.name + say(": %zu ADMM batches seen, the job has %zu", own.size(), sizes.size()));
      continue;
    }

    // First op of every batch after the first against the latest of the three terms
    int over = 0, by_slot = 0, by_tile = 0, worst = -1 << 30;
    std::vector<int64_t> gaps;
    for (size_t b = 0; b + 1 < own.size(); ++b) {
      const AdmmBatch& cur = batches[own[b]];
      const AdmmBatch& next = batches[own[b + 1]];
      const uint64_t from = cur.start, to = next.start;
      auto besides = [&](uint64_t a, uint64_t tiles_from) {
        int cycles = 0;
        for (const ArrayEvent& e : events) cycles += e.tile && e.cycle >= tiles_from && e.cycle < to ? 1 : 0;
        for (const Choice& c : choice_log().choices) cycles += c.drain && c.cycle >= a && c.cycle < to ? c.cost : 0;
        for (uint64_t c : strobes) cycles += c >= a && c < to ? 2 : 0;
        return uint64_t(cycles);
      };
      const uint64_t spaced = from + uint64_t(std::max(sizes[b], span)) + besides(from, from);
      uint64_t slot_free = 0;
      for (size_t q = own[b + 1]; q-- > 0;) {
        if (batches[q].tenant == t && batches[q].aslot == next.aslot) {
          slot_free = batches[q].last_final + uint64_t(slot_lag) + besides(batches[q].last_final, batches[q].last_final);
          break;
        }
      }
      uint64_t tile_free = 0;
      if (own[b] < tile_firsts.size() && tile_firsts[own[b]] >= from) {
        const uint64_t first_tile = tile_firsts[own[b]];
        tile_free = first_tile + uint64_t(tile_lag) + besides(first_tile, first_tile + uint64_t(tile_lag));
      } else {
        env.fail(s.name + say(": batch %zu has no first tile op in the array log", b));
      }
      const uint64_t allowed = std::max(spaced, std::max(slot_free, tile_free));
      by_slot += slot_free == allowed && slot_free > spaced ? 1 : 0;
      by_tile += tile_free == allowed && tile_free > std::max(spaced, slot_free) ? 1 : 0;
      gaps.push_back(int64_t(to - from));
      worst = std::max(worst, int(int64_t(to) - int64_t(allowed)));
      if (to > allowed) {
        if (over < 4) {
          env.note(s.name + say(": batch %zu has its first op %lld cycles after batch %zu, allowed %lld after it (max(v, SPAN) "
                                "term %lld, slot term %lld, tile wait term %lld)",
                                b + 1, (long long)(to - from), b, (long long)(allowed - from), (long long)(spaced - from),
                                (long long)slot_free - (long long)from, (long long)tile_free - (long long)from));
        }
        ++over;
      }
    }
    std::sort(gaps.begin(), gaps.end());
    const int64_t least = gaps.empty() ? 0 : gaps.front();
    const int64_t median = gaps.empty() ? 0 : gaps[gaps.size() / 2];
    const int64_t widest = gaps.empty() ? 0 : gaps.back();
    const uint32_t cost = mtr::job_cost(sz, s.job.desc, m.b.cfg[t]);
    const uint64_t took = p->last_cycle - s.accepted.front();
    env.note("MEASURE " + env.test_name + " " + s.name +
             say(": K = %d, %zu batches, first vector to last LLR %llu cycles against a job cost of %u; first ops %lld to "
                 "%lld apart (median %lld), %d set by a slot to free and %d by the tile wait, %d late, smallest margin %d",
                 s.job.desc.iter, own.size(), (unsigned long long)took, cost, (long long)least, (long long)widest,
                 (long long)median, by_slot, by_tile, over, -worst));
    if (over) env.fail(s.name + say(": %d of %zu batches have their first op later than the batch spacing allows", over, own.size() - 1));
  }
}

}  // namespace

const std::vector<TestCase>& cost_tests() {
  static const std::vector<TestCase> tests = {
      {"admm_short_batch_cost", test_admm_short_batch_cost},
      {"auto_budget_lowered", test_auto_budget_lowered},
      {"hold_order", test_hold_order},
      {"hold_order_s8", test_hold_order},
      {"admm_two_carriers", test_admm_two_carriers},
      {"admm_tile_order", test_admm_tile_order},
      {"admm_k1_gap", test_admm_k1_gap},
  };
  return tests;
}

}  // namespace tb
