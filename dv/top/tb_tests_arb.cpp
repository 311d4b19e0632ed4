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

int popcount(unsigned v) {
  int n = 0;
  for (; v; v &= v - 1) ++n;
  return n;
}

// Steps with the feeder until every expected packet is in.
void run_fed(Multi& m, Feeder& feed, uint64_t max_cycles) {
  const uint64_t end = m.env.cycle() + max_cycles;
  while (m.b.packets_pending() && m.env.cycle() < end && m.env.fail_count() <= m.env.max_failures) {
    feed.step();
    m.env.step();
    m.b.check_packets();
  }
  m.b.drain(2000);
}

// Every choice from cycle from on, with +dump=1.
void dump_choices(Env& env, uint64_t from) {
  if (!env.plusarg("dump", 0)) return;
  for (const Choice& c : choice_log().choices) {
    if (c.cycle < from) continue;
    env.note(say("choice %llu tenant %d %s cost %d deficit %d", (unsigned long long)c.cycle, c.tenant,
                 c.reserved ? "reserved" : "slack", c.cost, c.deficit_before));
  }
}

// Cycles of [from, to) in which the array issues neither a full op nor a tile op.
int idle_cycles(uint64_t from, uint64_t to) {
  int busy = 0;
  for (const ArrayEvent& e : array_log().events) {
    if (e.cycle >= from && e.cycle < to && (e.op_tenant >= 0 || e.tile)) ++busy;
  }
  return int(to - from) - busy;
}

int strobes_in(const std::vector<uint64_t>& strobes, uint64_t from, uint64_t to) {
  int n = 0;
  for (uint64_t s : strobes) n += s >= from && s < to ? 1 : 0;
  return n;
}

// The array may idle with a batch ready only for the spacing that SPAN covers after a batch of
// fewer than SPAN vectors, and after a strobe, whose next choice cycle finds no offer. Every
// choice in the window adds SPAN - v for its batch of v vectors, and every strobe two cycles.
int short_batch_allowance(const mtr::Sizes& sz, const std::vector<Stream>& jobs, const mtr::TenantCfg cfg[kTen],
                          uint64_t from, uint64_t to) {
  std::vector<int> sizes[kTen];
  for (const Stream& s : jobs) {
    for (const mtr::Batch& b : mtr::job_batch_list(s.job.desc, cfg[s.tenant])) sizes[s.tenant].push_back(b.nvec);
  }
  size_t next[kTen] = {0, 0, 0, 0};
  int allow = 0;
  for (const Choice& c : choice_log().choices) {
    if (c.drain || c.tenant < 0 || c.tenant >= kTen || next[c.tenant] >= sizes[c.tenant].size()) continue;
    const int v = sizes[c.tenant][next[c.tenant]++];
    if (c.cycle >= from && c.cycle < to) allow += std::max(0, mtr::span_cycles(sz) - v);
  }
  return allow;
}

void check_no_idle(Env& env, const std::string& what, uint64_t from, uint64_t to, const std::vector<uint64_t>& strobes,
                   int short_allow) {
  if (to <= from + 1000) {
    env.fail(what + say(": the window with a ready batch is only %d cycles, the idle check cannot run", int(to - from)));
    return;
  }
  const int idle = idle_cycles(from, to);
  const int allowed = 2 * strobes_in(strobes, from, to) + short_allow;
  env.note("MEASURE " + env.test_name + ": " + what + say(", %d idle array cycles in %d cycles with a ready batch, %d allowed",
                                                          idle, int(to - from), allowed));
  if (idle > allowed) {
    int shown = 0;
    uint64_t last = from;
    for (const ArrayEvent& e : array_log().events) {
      if (e.cycle < from || e.cycle >= to || !(e.op_tenant >= 0 || e.tile)) continue;
      if (e.cycle > last + 1 && shown < 6) {
        env.note(say("array idle from cycle %llu to %llu", (unsigned long long)(last + 1), (unsigned long long)(e.cycle - 1)));
        ++shown;
      }
      last = e.cycle;
    }
    env.fail(what + say(": the array idles %d cycles while a batch is ready", idle));
  }
}

// Late AUTO charges: the tile ops of every AUTO batch of tenant t whose prefetch reported an
// ADMM record, keyed by the cycle of the batch's choice. Prefetches go out in choice order, and
// drain turns send none.
std::map<uint64_t, int> late_charges(int t, int tile_ops) {
  std::map<uint64_t, int> late;
  std::vector<uint64_t> chosen;
  for (const Choice& c : choice_log().choices) {
    if (c.tenant == t && !c.drain) chosen.push_back(c.cycle);
  }
  int pf_tenant = -1;
  size_t seen = 0;
  for (const ArrayEvent& e : array_log().events) {
    if (e.pf_kind >= 0 && pf_tenant == t && seen > 0 && e.pf_kind == mtr::KIND_ADMM && seen <= chosen.size())
      late[chosen[seen - 1]] = tile_ops;
    if (e.pf_tenant >= 0) {
      pf_tenant = e.pf_tenant;
      if (e.pf_tenant == t) ++seen;
    }
  }
  return late;
}

// DEBT OF A SMALL-QUANTUM TENANT
// After a choice charged c with a credit of at most Q_T before it, tenant T
// needs D round ends with D Q_T > c - Q_T before it is eligible again. Every
// round end needs tenant B, which offers a batch throughout, to be
// ineligible, and raises B by Q_B (s = 0, because B's debt is below Q_B). So
// B is charged at least (D - 1) Q_B - (C_B - 1) between the two choices of T,
// C_B being B's largest charge. B's class follows its deficit, replayed from
// its choices and the strobes. A pair is skipped when T's second choice is
// reserved while B could only ask in the slack class, because T then requests
// alone and its round end may take a larger shift.
struct DebtResult {
  int pairs = 0;
  int skipped = 0;
  int64_t worst = 1 << 30;  // smallest margin of B's charge over the least the rules allow
};

DebtResult check_debt(Env& env, const std::string& what, int t, int q_t, int b, int q_b, int c_b, int rsv_b,
                      uint64_t from, uint64_t to, const std::map<uint64_t, int>& late, const std::vector<uint64_t>& strobes) {
  DebtResult r;
  const Choice* last = nullptr;
  int64_t b_charge = 0;
  int b_deficit = rsv_b;
  size_t next_strobe = 0;
  for (const Choice& c : choice_log().choices) {
    bool strobe_now = false;
    while (next_strobe < strobes.size() && strobes[next_strobe] <= c.cycle) {
      strobe_now = strobes[next_strobe] == c.cycle;
      b_deficit = rsv_b;
      ++next_strobe;
    }
    if (c.tenant == b) {
      // a strobe in the cycle of the choice loads R and drops the charge
      b_deficit = strobe_now ? rsv_b : c.deficit_before - (c.reserved ? c.cost : 0);
      if (c.cycle >= from && c.cycle < to) b_charge += c.cost;
      continue;
    }
    if (c.tenant != t || c.cycle < from || c.cycle >= to) continue;
    if (last != nullptr) {
      auto it = late.find(last->cycle);
      const int charge = last->cost + (it == late.end() ? 0 : it->second);
      const int d = charge < q_t ? 0 : (charge - q_t) / q_t + 1;
      const int64_t need = int64_t(d - 1) * q_b - (c_b - 1);
      if (c.reserved && b_deficit < c_b) {
        ++r.skipped;
      } else if (d >= 2) {
        ++r.pairs;
        r.worst = std::min(r.worst, b_charge - need);
        env.note(what + say(": tenant %d chosen at %llu after a charge of %d (%d round ends), tenant %d charged %lld since, at least %lld",
                            t, (unsigned long long)c.cycle, charge, d, b, (long long)b_charge, (long long)need));
        if (b_charge < need) {
          env.fail(what + say(": tenant %d chosen again at cycle %llu while it was in debt: tenant %d was charged %lld cycles since its last choice, the credit rules need at least %lld",
                              t, (unsigned long long)c.cycle, b, (long long)b_charge, (long long)need));
        }
      }
    }
    last = &c;
    b_charge = 0;
  }
  return r;
}

// Wait of every batch of a tenant from the cycle its last vector was accepted to its choice.
// The batches of a tenant are chosen in order, so the n-th choice is the n-th batch.
struct Wait {
  uint64_t ready = 0;
  uint64_t chosen = 0;
};

std::vector<Wait> batch_waits(const Multi& m, int t, const std::vector<const Stream*>& jobs) {
  std::vector<Wait> out;
  std::vector<uint64_t> chosen;
  for (const Choice& c : choice_log().choices) {
    if (c.tenant == t) chosen.push_back(c.cycle);
  }
  size_t k = 0;
  uint64_t previous = 0;
  for (const Stream* s : jobs) {
    for (const mtr::Batch& batch : mtr::job_batch_list(s->job.desc, m.b.cfg[t])) {
      Wait w;
      const size_t last = size_t(batch.first_vec + batch.nvec - 1);
      w.ready = last < s->accepted.size() ? s->accepted[last] : 0;
      // a tenant's batches are offered in order, so a batch waits for the choice of the one before
      w.ready = std::max(w.ready, previous);
      w.chosen = k < chosen.size() ? chosen[k] : 0;
      previous = w.chosen;
      ++k;
      out.push_back(w);
    }
  }
  return out;
}


// Wait bound of the model from the lowest credit the tenant can have at the start of the wait,
// one below its previous charge (it was chosen with a credit of at least one, and round ends only
// raise it), and with every ADMM slot full of tile ops when any tenant runs ADMM.
uint64_t wait_bound_after(const mtr::Sizes& sz, const std::vector<int>& quanta, size_t t, int previous_charge,
                          bool admm, int strobes) {
  mtr::WaitStart w;
  w.credit = 1 - previous_charge;
  int counted = 0;
  for (int q : quanta) counted += q > 0 ? 1 : 0;
  w.tile_ops = admm ? uint64_t(2 * counted * mtr::tile_max(sz)) : 0;
  w.strobes = strobes;
  return mtr::arb_wait_bound(sz, quanta, t, w);
}

// SMALL-QUANTUM TENANT BESIDE A BACKLOGGED TENANT
// Tenant S (0) runs one batch per UL job, tenant B (1) a backlog of MMSE
// jobs that the feeder keeps in its ring. Both are MMSE unless the plan says
// otherwise.
struct DebtPlan {
  int s_kind = mtr::KIND_MMSE;
  int s_iter = 1;
  int s_rsv = 48;
  int s_jobs = 4;
  int b_rsv = 4000;
  int b_prbs = 0;
  int b_jobs = 8;
  int sym = 11400;
  int64_t strobe_at = -1;  // a strobe this many cycles after the reference strobe, none when negative
  bool b_dl = false;       // B runs DL jobs on a ZF bank, whose ops leave the demapper to S's drain
};

struct DebtRun {
  std::vector<Choice> choices;
  std::vector<ArrayEvent> events;
  std::vector<DrainEvent> drain;
  std::vector<uint64_t> strobes;
  uint64_t ref = 0;        // strobe of symbol 0 of the jobs' slot
  uint64_t b_fed_end = 0;  // last vector of B handed to the driver
  uint64_t start = 0;      // start of the checked window, when S's vectors start
  uint64_t s_from = 0;     // S's vectors start, once B's ring holds a backlog
  std::vector<int> quanta;
  int b_rsv = 0;
  int short_allow = 0;     // idle cycles that short batches allow in the checked window
  std::vector<Stream> jobs;
  std::vector<std::vector<uint32_t>> s_packets;
  mtr::TenantCfg s_cfg;    // S's configuration, for the model's drain term
};

constexpr int kS = 0, kB = 1;
constexpr int kPrefillEgress = 128;  // beats

DebtRun run_debt(Env& env, const DebtPlan& p) {
  Multi m(env);
  DebtRun out;
  const bool admm = p.s_kind != mtr::KIND_MMSE;
  const int s_prbs = 4;
  const int floor[kTen] = {256, kFullSize ? 1400 : 1400, 0, 0};
  bring_up_checked(m, (1u << kS) | (1u << kB), p.sym, [&](int t, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.ul_deadline = 60000;
    if (t == kS) {
      // the share check allows S about 256 Q_S / (Q_S + Q_B), half that for a short quantum
      const int q_s = mtr::turn_quantum(p.s_rsv), q_b = mtr::turn_quantum(p.b_rsv);
      c.nprb = s_prbs;
      c.rsv = uint16_t(p.s_rsv);
      c.rate = std::min(8, 256 * q_s / ((q_s + q_b) * mtr::share_factor(m.b.sz, q_s)));
      c.admm_budget = p.s_kind == mtr::KIND_AUTO ? 1 : 0;
      c.auto_thr = 0x7FFFFFFF;
    } else {
      // a small egress partition fills while B's credits are held, so B's ring can fill behind it
      c.nprb = p.b_prbs;
      c.rsv = uint16_t(p.b_rsv);
      c.rate = 64;
      c.egr_size = kPrefillEgress;
      c.zf_sigma2 = 1u << 31;
      c.zf_power = 1u << 29;
    }
  }, floor);
  out.quanta = quanta_of(m.b, 0x3);
  out.b_rsv = p.b_rsv;
  out.s_cfg = m.b.cfg[kS];
  env.watchdog_cycles = 20 * uint64_t(p.sym);
  const int s1 = (env.slot() + 1) & 0xFF;
  mtr::Rng rng_s(env.seed * 131 + 1), rng_b(env.seed * 131 + 2);
  EstJob es = m.make_est(kS, s1, kLay, 0xF, 0, s_prbs, rng_s, p.s_kind);
  EstJob eb = m.make_est(kB, s1, kLay, 0xF, 0, p.b_prbs, rng_b, p.b_dl ? mtr::KIND_ZF : mtr::KIND_MMSE);
  m.start_est(kS, es, true);
  m.start_est(kB, eb, true);
  m.finish_est({{kS, &es}, {kB, &eb}}, 400000);

  out.jobs.reserve(size_t(p.s_jobs + p.b_jobs));
  for (int k = 0; k < p.s_jobs; ++k)
    out.jobs.push_back(m.make_ul(kS, es, s1, k, 0, s_prbs, k % 4, rng_s, admm ? p.s_iter : 1));
  if (!p.b_dl) {
    for (int k = 0; k < p.b_jobs; ++k) out.jobs.push_back(m.make_ul(kB, eb, s1, k, 0, p.b_prbs, mtr::MOD_QPSK, rng_b));
  }
  // DL jobs of B from symbol 2 on, so that the first one's deadline (its strobe) leaves room for the fill
  std::vector<DlStream> dl;
  dl.reserve(size_t(p.b_jobs));
  for (int k = 0; p.b_dl && k < p.b_jobs; ++k) dl.push_back(make_dl(m, kB, eb, s1, k + 2, 0, p.b_prbs, kLay, rng_b));
  mtr::AdmitState admit[kTen];
  for (mtr::AdmitState& a : admit) {
    a.slot = env.slot();
    a.sym = env.symbol();
  }
  Feeder feed(m);
  for (Stream& j : out.jobs) {
    const int code = mtr::validate_push(m.b.sz, j.job.desc, m.b.cfg[j.tenant], m.b.host, admit[j.tenant]);
    if (code != mtr::VE_NONE) env.fatal(j.name + say(": the model refuses the job with code %d", code));
    expect_and_push(m, j);
    feed.add(&j);
  }
  for (DlStream& j : dl) {
    const int code = mtr::validate_push(m.b.sz, j.job.desc, m.b.cfg[kB], m.b.host, admit[kB]);
    if (code != mtr::VE_NONE) env.fatal(j.name + say(": the model refuses the job with code %d", code));
    expect_and_push(m, j);
  }

  // B's layer vectors, kept near the target level as the feeder does for antenna vectors
  uint64_t lay_sent = 0, lay_accepted = 0;
  size_t dl_job = 0, dl_vec = 0;
  int lay_target = 0;
  env.lay.on_accept = [&](const LayVector& v, uint64_t) {
    if (v.tenant == kB) ++lay_accepted;
  };
  auto feed_dl = [&]() {
    if (dl_job >= dl.size() || lay_target == 0) return;
    if (dl_job >= 2) {
      const std::vector<DlRxPacket>& got = m.b.dl_log[kB];
      if (got.size() + 2 <= dl_job || got[dl_job - 2].last_cycle + 32 > env.cycle()) return;
    }
    if (ring_levels().level[kB][1] + int(lay_sent - lay_accepted) >= lay_target) return;
    const DlJob& job = dl[dl_job].job;
    LayVector v;
    v.tenant = kB;
    v.slot = job.desc.slot;
    v.symbol = job.desc.sym;
    v.sos = dl_vec == 0;
    v.last = dl_vec + 1 == job.s.size();
    for (int l = 0; l < kLay; ++l) {
      v.lay[l].i = int16_t(job.s[dl_vec][size_t(l)].re);
      v.lay[l].q = int16_t(job.s[dl_vec][size_t(l)].im);
    }
    env.lay.push_at(v, env.cycle());
    ++lay_sent;
    if (++dl_vec == job.s.size()) {
      dl_vec = 0;
      if (++dl_job == dl.size()) out.b_fed_end = env.cycle();
    }
  };

  start_logs(env);
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    out.strobes.push_back(cycle);
    if (slot == s1 && symbol == 0 && out.ref == 0) out.ref = cycle;
  };
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  const uint64_t end = env.cycle() + uint64_t(p.s_jobs + p.b_jobs + 6) * uint64_t(p.sym);
  bool placed = false, placed_feed = false;
  const int b_target = std::min((p.b_dl ? m.b.cfg[kB].ling_size : m.b.cfg[kB].aing_size) - 64, 900);
  while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
    // Vectors follow the reference strobe, when the jobs are bound, so S's first choice falls after it
    // B's ring fills behind its held credits before S's vectors start, so that B offers a
    // batch in every cycle from then on (the array takes vectors as fast as one port brings them)
    if (out.ref != 0 && !placed_feed && env.cycle() >= out.ref + 16) {
      if (p.b_dl) {
        lay_target = b_target;
        env.dl.hold = true;
      } else {
        feed.set_target(kB, b_target, out.ref + 16);
        env.sink.hold_credits[kB] = true;
      }
      placed_feed = true;
    }
    if (placed_feed && out.s_from == 0 && ring_levels().level[kB][p.b_dl ? 1 : 0] >= b_target - 64) {
      env.sink.hold_credits[kB] = false;
      env.dl.hold = false;
      out.s_from = env.cycle();
      feed.set_target(kS, 200, out.s_from);
    }
    if (p.strobe_at >= 0 && !placed && out.ref != 0) {
      env.strobe_in(int(out.ref + uint64_t(p.strobe_at) - env.cycle()));
      placed = true;
    }
    feed.step();
    feed_dl();
    env.step();
    m.b.check_packets();
    m.b.check_dl();
  }
  m.b.drain(2000);
  env.on_strobe = nullptr;
  env.lay.on_accept = nullptr;
  stop_logs();
  if (!p.b_dl) out.b_fed_end = feed.done_at(kB);
  for (int t : {kS, kB}) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }
  if (admm) {
    for (int k = 0; k < p.s_jobs; ++k) {
      const LlrPacket* pk = m.packet_of(kS, size_t(k));
      if (pk) check_box(m, out.jobs[size_t(k)], es, *pk);
    }
  }
  for (const LlrPacket& pk : m.b.received_log[kS]) {
    std::vector<uint32_t> words;
    for (const LlrBeat& beat : pk.beats) words.insert(words.end(), beat.data, beat.data + kBeatWords);
    out.s_packets.push_back(words);
  }
  out.choices = choice_log().choices;
  out.events = array_log().events;
  out.drain = drain_log().events;
  out.start = out.s_from;
  out.short_allow = short_batch_allowance(m.b.sz, out.jobs, m.b.cfg, out.start + 200, out.b_fed_end);
  dump_choices(env, out.ref);
  return out;
}

// Restores the logs of a run for the checks that read them.
void load_logs(const DebtRun& r) {
  choice_log().choices = r.choices;
  array_log().events = r.events;
}

// Debt pairs of S against B over the run, with the least number of pairs the test needs.
void debt_pairs(Env& env, const DebtRun& r, const std::string& what, const std::map<uint64_t, int>& late, int least) {
  const mtr::Sizes sz = build_sizes();
  const int c_b = mtr::batch_hold(sz);
  const DebtResult d = check_debt(env, what, kS, r.quanta[kS], kB, r.quanta[kB], c_b, r.b_rsv, r.start, r.b_fed_end, late, r.strobes);
  env.note("MEASURE " + env.test_name + say(": %d debt pairs checked, %d skipped, smallest margin %lld cycles of B", d.pairs,
                                            d.skipped, (long long)(d.pairs ? d.worst : 0)));
  if (d.pairs < least) env.fail(what + say(": only %d pairs of choices of S with B backlogged, the check needs %d", d.pairs, least));
}

// Waits of S's batches against the wait bound with S's charges.
void debt_waits(Env& env, const DebtRun& r, const std::string& what, const std::map<uint64_t, int>& late, bool admm) {
  const mtr::Sizes sz = build_sizes();
  std::vector<uint64_t> chosen;
  std::vector<int> charge;
  for (const Choice& c : r.choices) {
    if (c.tenant != kS || c.drain) continue;
    chosen.push_back(c.cycle);
    auto it = late.find(c.cycle);
    charge.push_back(c.cost + (it == late.end() ? 0 : it->second));
  }
  int worst = 1 << 30;
  for (size_t k = 0; k < r.jobs.size(); ++k) {
    const Stream& s = r.jobs[k];
    if (s.tenant != kS || int(k) >= int(chosen.size())) continue;
    if (s.accepted.empty()) continue;
    // S's batch is ready once its vectors are in and no earlier than the choice of the one before
    uint64_t ready = s.accepted.back();
    int previous = 1;
    if (k > 0) {
      ready = std::max(ready, chosen[k - 1]);
      previous = charge[k - 1];
    }
    const int strobes = strobes_in(r.strobes, ready, chosen[k]);
    const uint64_t bound = wait_bound_after(sz, r.quanta, kS, previous, admm, strobes);
    const int64_t wait = int64_t(chosen[k]) - int64_t(ready);
    worst = std::min(worst, int(int64_t(bound) - wait));
    if (wait > int64_t(bound)) env.fail(what + say(": batch %d of S waited %lld cycles for its choice, bound %llu", int(k), (long long)wait, (unsigned long long)bound));
  }
  env.note("MEASURE " + env.test_name + say(": smallest margin of S to the wait bound %d cycles", worst));
}

// RSV 20: QUANTUM OF ONE FROM A SHIFT OF ZERO
// Tenant S reserves 20 cycles, so R >> QSHIFT is zero and its quantum must be
// one. At full size a 1-PRB job costs SPAN = 39, so S reserves 39 there, the
// least that admits a job, with the same quantum. S runs alone with one job
// per symbol, then with all its jobs at once beside two backlogged tenants.
// Every job of S must complete with the model's LLRs, every batch must be
// chosen within the wait bound, each batch must leave S the debt of its
// charge, and the array must not idle while B and C have work. S's rings are
// the smallest the model's ring check takes.
void test_arb_rsv20(Env& env) {
  const mtr::Sizes sz = build_sizes();
  const int S = 2, B = 0, C = 1;
  const int rsv_s = kFullSize ? 39 : 20;
  const int sym = kFullSize ? 11400 : 3000;
  const int symbols = 8;
  struct SWait {
    int part;
    int wait;
    int strobes;
    std::vector<int> quanta;
    int previous = 1;
  };
  std::vector<SWait> waits;
  if (mtr::turn_quantum(rsv_s) != 1) env.fail(say("the model's quantum of RSV %d is %d, not one", rsv_s, mtr::turn_quantum(rsv_s)));
  for (int beside = 0; beside < 2; ++beside) {
    Multi m(env);
    const unsigned mask = beside ? (1u << S) | (1u << B) | (1u << C) : (1u << S);
    const int floor[kTen] = {1024, 512, 0, 0};
    const int b_prbs = kFullSize ? 96 : 40, c_prbs = kFullSize ? 48 : 16;
    bring_up_checked(m, mask, sym, [&](int t, mtr::TenantCfg& c) {
      // BACKLOG_CYCLES is written at its reset value, which the host page no longer has
      m.b.host.backlog_cycles = 2048;
      c.ul_deadline = uint16_t(2 * sym);
      if (t == S) {
        // beside B and C the share check leaves S, at a quantum of one, no rate
        c.nprb = 8;
        c.rsv = uint16_t(rsv_s);
        c.rate = beside ? 0 : 20;
      } else {
        c.nprb = t == B ? b_prbs : c_prbs;
        c.rsv = uint16_t(t == B ? sym / 2 : sym / 4);
        c.rate = t == B ? 40 : 20;
        c.egr_size = kPrefillEgress;
      }
    }, floor);
    if (!beside && env.read(kHostBacklog) != 0) env.fail("BACKLOG_CYCLES at 0x028 does not read zero");
    const std::string part = beside ? "beside B and C" : "alone";
    env.note(part + say(": S reserves %d (quantum %d), antenna ring %d", rsv_s, mtr::turn_quantum(rsv_s), m.b.cfg[S].aing_size));
    const std::vector<int> quanta = quanta_of(m.b, mask);
    env.watchdog_cycles = 20 * uint64_t(sym);
    const int s1 = (env.slot() + 1) & 0xFF;
    mtr::Rng rng(env.seed * 53 + uint64_t(beside));
    std::vector<EstJob> est;
    est.reserve(3);
    std::vector<std::pair<int, EstJob*>> done;
    for (int t : {S, B, C}) {
      if (!((mask >> t) & 1)) continue;
      est.push_back(m.make_est(t, s1, kLay, 0xF, 0, m.b.cfg[t].nprb, rng));
      m.start_est(t, est.back(), true);
      done.push_back({t, &est.back()});
    }
    m.finish_est(done, 400000);
    std::vector<Stream> jobs;
    jobs.reserve(size_t(symbols * 3));
    Feeder feed(m);
    Cues cues;
    mtr::AdmitState admit[kTen];
    for (mtr::AdmitState& a : admit) {
      a.slot = env.slot();
      a.sym = env.symbol();
    }
    for (int k = 0; k < symbols; ++k) {
      jobs.push_back(m.make_ul(S, est[0], s1, k, k, 1, k % 4, rng));
      if (!beside) cues.ul(jobs.back(), s1, k, 400 + uint64_t(97 * k), 1.0);
      if (beside) {
        jobs.push_back(m.make_ul(B, est[1], s1, k, 0, b_prbs, mtr::MOD_QPSK, rng));
        jobs.push_back(m.make_ul(C, est[2], s1, k, 0, c_prbs, mtr::MOD_QPSK, rng));
      }
    }
    for (Stream& j : jobs) {
      const int code = mtr::validate_push(m.b.sz, j.job.desc, m.b.cfg[j.tenant], m.b.host, admit[j.tenant]);
      if (code != mtr::VE_NONE) env.fatal(j.name + say(": the model refuses the job with code %d", code));
      expect_and_push(m, j);
      if (beside) feed.add(&j);
    }
    std::vector<uint64_t> strobes;
    uint64_t fill_end = 0;
    cues.arm(m);
    auto cue = env.on_strobe;
    env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
      strobes.push_back(cycle);
      if (slot == s1 && symbol == 0 && beside) {
        fill_end = cycle + 1500;
        feed.set_target(B, 600, cycle + 16);
        feed.set_target(C, 300, cycle + 16);
        env.sink.hold_credits[B] = true;
        env.sink.hold_credits[C] = true;
      }
      cue(slot, symbol, cycle);
    };
    start_logs(env);
    env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
    env.strobe_in(200);
    // B and C fill their rings behind held credits, then offer batches back to back
    uint64_t from = 0;
    const uint64_t end = env.cycle() + uint64_t(symbols + 4) * uint64_t(sym);
    while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
      // the rings hold at most the two bound jobs of each tenant, so the fill also ends after a while
      const bool full = ring_levels().level[B][0] >= 536 && ring_levels().level[C][0] >= 236;
      if (beside && from == 0 && fill_end != 0 && (full || env.cycle() >= fill_end)) {
        env.sink.hold_credits[B] = false;
        env.sink.hold_credits[C] = false;
        from = env.cycle() + 100;
        // S's jobs all come now, so that its batches follow one another in its debt
        feed.set_target(S, 100, env.cycle());
      }
      feed.step();
      env.step();
      m.b.check_packets();
    }
    m.b.drain(2000);
    if (beside && from == 0) env.fail("the rings of B and C did not fill");
    env.on_strobe = nullptr;
    stop_logs();
    for (int t = 0; t < kTen; ++t) {
      if (!((mask >> t) & 1)) continue;
      m.b.check_completions(t, 20000);
      check_clean(m, t);
    }
    // a batch is ready while either backlogged tenant is still fed
    if (beside) {
      const uint64_t to = std::max(feed.done_at(B), feed.done_at(C));
      check_no_idle(env, part, from, to, strobes, short_batch_allowance(sz, jobs, m.b.cfg, from, to));
      // S's debt of SPAN - 1 after each batch holds it back for SPAN - 1 round ends of B
      const DebtResult d = check_debt(env, part, S, quanta[size_t(S)], B, quanta[size_t(B)], mtr::batch_hold(sz),
                                      m.b.cfg[B].rsv, from, feed.done_at(B), {}, strobes);
      env.note("MEASURE " + env.test_name + say(": %d pairs of S's choices checked against its debt, %d skipped", d.pairs, d.skipped));
      if (d.pairs < 1) env.fail(part + ": no pair of S's choices with B backlogged, the debt check cannot run");
    }

    // waits of S's batches, checked against the bound once both parts have run
    std::vector<const Stream*> s_jobs;
    for (const Stream& j : jobs) {
      if (j.tenant == S) s_jobs.push_back(&j);
    }
    for (const Wait& w : batch_waits(m, S, s_jobs)) {
      if (w.chosen == 0 || w.ready == 0) {
        env.fail(part + ": a batch of S was not chosen");
        continue;
      }
      waits.push_back({beside, int(int64_t(w.chosen) - int64_t(w.ready)), strobes_in(strobes, w.ready, w.chosen), quanta});
      // every batch of S is one 12-vector batch, charged SPAN, and the first starts from the credit of reset
      waits.back().previous = waits.size() == 1 || waits[waits.size() - 2].part != beside ? 1 : mtr::span_cycles(sz);
    }
  }
  int longest[2] = {0, 0};
  for (const SWait& w : waits) {
    longest[w.part] = std::max(longest[w.part], w.wait);
    const uint64_t bound = wait_bound_after(sz, w.quanta, size_t(S), w.previous, false, w.strobes);
    if (w.wait > int64_t(bound)) env.fail(say("part %d: a batch of S waited %d cycles, the model's bound is %llu", w.part, w.wait, (unsigned long long)bound));
  }
  env.note("MEASURE " + env.test_name + say(": longest wait of a batch of S %d cycles alone, %d beside B and C", longest[0], longest[1]));
}

// QUANTUM OF ONE WITH 48-VECTOR BATCHES
// S reserves 48 cycles (quantum one) and runs four 4-PRB jobs, each one
// 48-vector batch, offered together; B is backlogged at a quantum of about
// 125 (62 at 8 x 4). After each batch S owes 47 cycles, so B takes 47 round
// ends before S is chosen again. The array must never idle while B has work.
void test_arb_quantum_one(Env& env) {
  DebtPlan p;
  p.s_rsv = 48;
  p.s_jobs = 4;
  p.b_rsv = kFullSize ? 4000 : 2000;
  p.b_prbs = kFullSize ? 273 : 64;
  p.b_jobs = kFullSize ? 8 : 14;
  p.sym = kFullSize ? 11400 : 3000;
  const DebtRun r = run_debt(env, p);
  load_logs(r);
  if (mtr::turn_quantum(p.s_rsv) != 1) env.fail("the model's quantum of S is not one");
  check_no_idle(env, "S beside backlogged B", r.start + 200, r.b_fed_end, r.strobes, r.short_allow);
  debt_pairs(env, r, "quantum one", {}, 2);
  debt_waits(env, r, "quantum one", {}, false);
}

// SMALL QUANTUM PASSED OVER FOR DEBT
// S runs ADMM at K = 8, one 48-vector batch per job, charged C_MAX = 144
// (240 at 8 x 4) at its choice, with a reservation of four batches (quantum
// 18, 30 at 8 x 4). Its credit goes to about -126 (-210), so B is chosen until
// eight round ends have raised it.
void test_arb_debt(Env& env) {
  const mtr::Sizes sz = build_sizes();
  DebtPlan p;
  p.s_kind = mtr::KIND_ADMM;
  p.s_iter = 8;
  p.s_rsv = 4 * mtr::cost_max(sz);
  p.s_jobs = 4;
  p.b_rsv = kFullSize ? 4000 : 2000;
  p.b_prbs = kFullSize ? 273 : 64;
  p.b_jobs = kFullSize ? 6 : 10;
  p.sym = kFullSize ? 11400 : 3000;
  const DebtRun r = run_debt(env, p);
  load_logs(r);
  // A drain turn of S is charged its length L, at most the drain term of S's job in the model.
  int drains = 0;
  for (const Choice& c : r.choices) {
    if (c.tenant != kS) continue;
    if (c.drain) {
      const Stream* job = nullptr;
      for (const Stream& j : r.jobs)
        if (j.tenant == kS) job = &j;
      const int term = job ? int(mtr::drain_term(sz, job->job.desc, r.s_cfg)) : 0;
      ++drains;
      if (c.cost < 1 || c.cost > term) env.fail(say("S's drain turn charged %d at its choice, the model's drain term is %d", c.cost, term));
    } else if (c.cost != mtr::cost_max(sz)) {
      env.fail(say("S charged %d at its choice, the model's batch cost is %d", c.cost, mtr::cost_max(sz)));
    }
  }
  env.note("MEASURE " + env.test_name + say(": %d drain turns of S", drains));
  debt_pairs(env, r, "ADMM debt", {}, 2);
  debt_waits(env, r, "ADMM debt", {}, true);
}

// LATE AUTO CHARGE AFTER THE TURN HAS PASSED ON
// S runs AUTO at K = 8 with every group built as ADMM. Each batch is charged
// 48 at its choice, which already takes S's credit of 18 (30) below zero, so
// the turn passes to B, and the tile ops when the prefetch reports the ADMM
// record. S may only come back once round ends have raised it over both
// charges. In the first form B runs DL jobs, whose ops leave every demapper
// slot to S's drain, so that S's next AUTO batch is ready soon after the one
// before. In the second B runs MMSE jobs from its backlog, whose ops take
// every demapper slot, so S's drains need their own turns, and each must end
// within the model's drain bound.
void run_auto_late(Env& env, bool mmse_neighbour) {
  const mtr::Sizes sz = build_sizes();
  DebtPlan p;
  p.s_kind = mtr::KIND_AUTO;
  p.s_iter = 8;
  p.b_dl = !mmse_neighbour;
  p.s_rsv = 4 * mtr::cost_max(sz);
  p.s_jobs = 4;
  p.b_rsv = kFullSize ? 4000 : 2000;
  p.b_prbs = kFullSize ? 273 : 64;
  p.b_jobs = kFullSize ? 6 : 10;
  p.sym = kFullSize ? 11400 : 3000;
  const DebtRun r = run_debt(env, p);
  load_logs(r);
  const int tile = int(mtr::tile_cycles(sz, 48, p.s_iter));
  const std::map<uint64_t, int> late = late_charges(kS, tile);
  int s_choices = 0;
  const std::vector<uint64_t> turns = drain_turns(kS, r.choices);
  for (const Choice& c : r.choices) {
    if (c.tenant != kS || std::count(turns.begin(), turns.end(), c.cycle)) continue;
    ++s_choices;
    if (c.cost != mtr::batch_hold(sz)) env.fail(say("S's AUTO batch charged %d at its choice, expected max(v, SPAN) = %d", c.cost, mtr::batch_hold(sz)));
  }
  env.note(say("S: %d batch choices, %d drain turns, %d prefetches reported ADMM records; window %llu to %llu", s_choices,
               int(turns.size()), int(late.size()), (unsigned long long)r.start, (unsigned long long)r.b_fed_end));
  for (const Choice& c : r.choices) {
    if (c.tenant == kS) env.note(say("S chosen at %llu, %s, charged %d", (unsigned long long)c.cycle, c.reserved ? "reserved" : "slack", c.cost));
  }
  if (int(late.size()) != s_choices || s_choices != p.s_jobs) env.fail(say("%d AUTO batches of S, %d reported as ADMM records", s_choices, int(late.size())));
  debt_pairs(env, r, "late AUTO charge", late, 2);
  if (!mmse_neighbour) return;
  DrainLog log;
  log.events = r.drain;
  std::vector<std::string> problems;
  const std::vector<AdmmBatch> batches = admm_batches(log, mtr::tiles(sz), &problems);
  for (const std::string& s : problems) env.fail("drain probe: " + s);
  check_drain_waits(env, "S beside B's MMSE backlog", batches, kS, r.quanta);
}

void test_arb_auto_late(Env& env) { run_auto_late(env, false); }
void test_arb_auto_late_mmse(Env& env) { run_auto_late(env, true); }

// RESERVED CHOICE IN THE STROBE CYCLE
// The first run finds the cycle of S's first (reserved) choice. The second run
// repeats it with a strobe placed on that cycle. The strobe drops the interval
// charge, so S's next choice must see its whole reservation, but the turn
// credit must still be charged: S, at a quantum of 3, owes 45 cycles and B
// takes 15 round ends before S's second batch. Both runs give the model's
// LLRs, and S's LLRs are the same in both.
void test_arb_strobe_choice(Env& env) {
  DebtPlan p;
  p.s_rsv = 96;
  p.s_jobs = 2;
  p.b_rsv = kFullSize ? 4000 : 2000;
  p.b_prbs = kFullSize ? 273 : 64;
  p.b_jobs = kFullSize ? 3 : 6;
  p.sym = kFullSize ? 11400 : 3000;
  const DebtRun learn = run_debt(env, p);
  uint64_t first = 0;
  for (const Choice& c : learn.choices) {
    if (c.tenant == kS && c.cycle > learn.ref) {
      first = c.cycle;
      if (!c.reserved) env.fail("S's first choice is not reserved");
      break;
    }
  }
  if (first == 0) env.fatal("S was never chosen after the reference strobe");
  p.strobe_at = int64_t(first - learn.ref);
  if (p.strobe_at >= p.sym) env.fatal("S's first choice falls after the next strobe, the strobe cannot be moved onto it");
  env.note(say("S's first choice %lld cycles after the reference strobe", (long long)p.strobe_at));
  const DebtRun r = run_debt(env, p);
  load_logs(r);
  const uint64_t at = r.ref + uint64_t(p.strobe_at);
  if (std::find(r.strobes.begin(), r.strobes.end(), at) == r.strobes.end()) env.fail(say("no strobe at cycle %llu", (unsigned long long)at));
  const Choice* on = nullptr;
  const Choice* next = nullptr;
  for (const Choice& c : r.choices) {
    if (c.tenant != kS) continue;
    if (c.cycle == at) on = &c;
    else if (on != nullptr && next == nullptr) next = &c;
  }
  if (on == nullptr) {
    env.fail("S is not chosen in the strobe cycle of the second run, the runs differ before it");
  } else {
    if (!on->reserved) env.fail("S's choice in the strobe cycle is not reserved");
    if (next == nullptr) env.fail("S's second batch was not chosen");
    else if (strobes_in(r.strobes, at + 1, next->cycle + 1) == 0 && next->deficit_before != p.s_rsv)
      env.fail(say("S's deficit at its next choice is %d, the strobe should have dropped the charge of %d", next->deficit_before, p.s_rsv));
  }
  debt_pairs(env, r, "choice in the strobe cycle", {}, 1);
  if (r.s_packets != learn.s_packets) env.fail("S's LLR packets differ between the two runs");
}

// ZF TENANT WITH UL AND DL AT THE SLOT BOUNDARY
// Tenant Z runs UL jobs of symbols 12 and 13 of slot n on its MMSE bank and
// DL jobs of symbols 0 and 1 of slot n + 1 on its ZF bank, one 48-vector
// batch each, whose vectors all arrive at the strobe of symbol 13. B is
// backlogged beside it. Z's UL and DL batches must alternate while both are
// ready, and both come from one turn credit: at a quantum of 3 every batch of
// Z leaves it 45 cycles in debt, so B takes 15 round ends between any two
// batches of Z, UL or DL.
void test_arb_zf_boundary(Env& env) {
  const mtr::Sizes sz = build_sizes();
  Multi m(env);
  const int Z = 0, B = 1;
  const int sym = kFullSize ? 11400 : 3000;
  const int z_prbs = 4;
  const int b_prbs = kFullSize ? 160 : 64;
  const int floor[kTen] = {640, 1200, 0, 0};
  bring_up_checked(m, 0x3, sym, [&](int t, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 29;
    c.dl_lead = 0;
    c.ul_deadline = uint16_t(2 * sym);
    c.nprb = t == Z ? z_prbs : b_prbs;
    // UL of symbol 13 and DL of symbol 0 of the next slot share one interval
    c.rsv = uint16_t(t == Z ? 2 * mtr::batch_hold(sz) : (kFullSize ? 4000 : 2000));
    c.rate = t == Z ? 2 : 64;
    if (t == B) c.egr_size = kPrefillEgress;
  }, floor);
  const std::vector<int> quanta = quanta_of(m.b, 0x3);
  env.watchdog_cycles = 20 * uint64_t(sym);
  const int n = (env.slot() + 1) & 0xFF, n1 = (env.slot() + 2) & 0xFF;
  mtr::Rng rng_z(env.seed * 71 + 1), rng_b(env.seed * 71 + 2);
  EstJob mmse = m.make_est(Z, n, kLay, 0xF, 0, z_prbs, rng_z);
  EstJob zf = m.make_est(Z, n1, kLay, 0xF, 0, z_prbs, rng_z, mtr::KIND_ZF);
  EstJob eb = m.make_est(B, n, kLay, 0xF, 0, b_prbs, rng_b);
  m.start_est(Z, mmse, true);
  m.start_est(B, eb, true);
  m.finish_est({{Z, &mmse}, {B, &eb}}, 400000);
  m.start_est(Z, zf, true);
  m.finish_est({{Z, &zf}}, 400000);

  std::vector<Stream> ul;
  std::vector<DlStream> dl;
  std::vector<Stream> bj;
  ul.reserve(2);
  dl.reserve(2);
  bj.reserve(6);
  Cues cues;
  for (int k = 0; k < 2; ++k) {
    ul.push_back(m.make_ul(Z, mmse, n, 12 + k, 0, z_prbs, k % 4, rng_z));
    cues.ul(ul.back(), n, 13, 16, 1.0);
  }
  for (int k = 0; k < 2; ++k) {
    dl.push_back(make_dl(m, Z, zf, n1, k, 0, z_prbs, kLay, rng_z));
    cues.dl(dl.back(), n, 13, 16, 1.0);
  }
  for (int k = 0; k < 6; ++k) bj.push_back(m.make_ul(B, eb, k < 2 ? n : n1, k < 2 ? 12 + k : k - 2, 0, b_prbs, mtr::MOD_QPSK, rng_b));
  Feeder feed(m);
  for (Stream& s : ul) expect_and_push(m, s);
  for (DlStream& s : dl) expect_and_push(m, s);
  for (Stream& s : bj) {
    expect_and_push(m, s);
    feed.add(&s);
  }
  std::vector<uint64_t> strobes;
  cues.arm(m);
  auto cue = env.on_strobe;
  uint64_t boundary = 0;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    strobes.push_back(cycle);
    if (slot == n && symbol == 13) boundary = cycle;
    cue(slot, symbol, cycle);
  };
  env.advance_to(n, 9);
  env.strobe_in(200);
  start_logs(env);
  const uint64_t end = env.cycle() + uint64_t(8) * uint64_t(sym);
  while ((m.b.packets_pending() || m.b.expected_dl[Z].size()) && env.cycle() < end && env.fail_count() <= env.max_failures) {
    // B's ring fills behind held credits in symbol 12 and B runs from the boundary on
    if (env.slot() == n && env.symbol() == 12 && !env.sink.hold_credits[B] && boundary == 0) {
      feed.set_target(B, 900);
      env.sink.hold_credits[B] = true;
    }
    if (boundary != 0) env.sink.hold_credits[B] = false;
    feed.step();
    env.step();
    m.b.check_packets();
    m.b.check_dl();
  }
  m.b.drain(2000);
  env.on_strobe = nullptr;
  stop_logs();
  dump_choices(env, boundary);
  for (int t : {Z, B}) {
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }
  if (!m.b.expected_dl[Z].empty()) env.fail("DL packets of Z missing");

  // Z's batches in choice order, UL or DL from the path of their ops
  std::vector<int> paths;
  int run_tenant = -1;
  for (const ArrayEvent& e : array_log().events) {
    if (e.op_tenant < 0) continue;
    if (e.op_tenant != run_tenant && e.op_tenant == Z && e.cycle > boundary) paths.push_back(e.op_path);
    run_tenant = e.op_tenant;
  }
  const int ul_batches = int(2 * mtr::job_batch_list(ul[0].job.desc, m.b.cfg[Z]).size());
  const int dl_batches = int(2 * mtr::job_batch_list(dl[0].job.desc, m.b.cfg[Z]).size());
  std::string order;
  for (int path : paths) order += path == 2 ? 'D' : 'U';
  env.note("Z's batches after the boundary: " + order);
  int ul_seen = 0, dl_seen = 0, repeats = 0;
  for (size_t k = 0; k < paths.size(); ++k) {
    const bool both_left = ul_seen < ul_batches && dl_seen < dl_batches;
    if (k > 0 && both_left && paths[k] == paths[k - 1]) ++repeats;
    (paths[k] == 2 ? dl_seen : ul_seen) += 1;
  }
  if (repeats) env.fail(say("Z's UL and DL batches do not alternate while both are ready (%d repeats): ", repeats) + order);
  if (ul_seen + dl_seen != ul_batches + dl_batches) env.fail(say("only %d batches of Z seen after the boundary", ul_seen + dl_seen));

  // one credit for both: B takes a round end between any two batches of Z
  std::vector<uint64_t> z_choice;
  for (const Choice& c : choice_log().choices) {
    if (c.tenant == Z && c.cycle > boundary) z_choice.push_back(c.cycle);
  }
  const uint64_t b_end = feed.done_at(B) ? feed.done_at(B) : env.cycle();
  const DebtResult d = check_debt(env, "ZF boundary", Z, quanta[size_t(Z)], B, quanta[size_t(B)], mtr::batch_hold(sz),
                                  m.b.cfg[B].rsv, boundary, b_end, {}, strobes);
  env.note("MEASURE " + env.test_name + say(": %d pairs of Z's choices checked against one credit", d.pairs));
  if (d.pairs < 3) env.fail(say("only %d pairs of Z's choices with B backlogged", d.pairs));
}


// HOST REGISTERS THAT A REFUSED WRITE MUST LEAVE AS THEY ARE
std::vector<std::pair<uint32_t, uint32_t>> host_snapshot(Env& env) {
  std::vector<uint32_t> addr = {kHostId, kHostParams, kHostTenEn, kHostSymCycles, kHostIrqEnable, kHostBacklog};
  for (int t = 0; t < kTen; ++t) {
    for (uint32_t r = kHostCmemBase; r <= kHostRate; r += 4) addr.push_back(host_tenant_reg(t, r));
  }
  std::vector<std::pair<uint32_t, uint32_t>> out;
  for (uint32_t a : addr) out.push_back({a, env.read(a)});
  return out;
}

// One host write that the model's check refuses: pslverr, HOST_IRQ_STATUS bit 1, one
// EL_CONFIG entry with the given tag, and every host register unchanged.
void expect_refused(Multi& m, uint32_t addr, uint32_t data, uint32_t tag, const std::string& what) {
  Env& env = m.env;
  env.write(kHostIrqStatus, 0x3);
  m.b.read_host_error_log();
  const auto before = host_snapshot(env);
  const ApbResult r = env.apb(true, addr, data);
  if (!r.slverr) env.fail(what + ": the write is accepted, the model's host check refuses it");
  if (!((env.read(kHostIrqStatus) >> 1) & 1)) env.fail(what + ": HOST_IRQ_STATUS bit 1 not set");
  const std::vector<uint32_t> log = m.b.read_host_error_log();
  if (log.size() != 1 || ((log[0] >> 4) & 0xF) != kElConfig || ((log[0] >> 8) & 0xFF) != tag) {
    env.fail(what + say(": host error log holds %d entries, first ", int(log.size())) + (log.empty() ? std::string("none") : hex32(log[0])) +
             say(", expected one EL_CONFIG entry with tag 0x%x", tag));
  }
  const auto after = host_snapshot(env);
  for (size_t k = 0; k < before.size(); ++k) {
    if (before[k].second != after[k].second)
      env.fail(what + say(": register 0x%03x reads 0x%08x after the refused write, 0x%08x before", before[k].first, after[k].second, before[k].second));
  }
  env.write(kHostIrqStatus, 0x3);
  env.note(what + ": refused");
}

// ENABLE THAT BREAKS A TENANT ENABLED EARLIER
// Tenant A is enabled alone. Enabling B beside it is refused when A's share
// or ring check fails with B counted, even though B's own settings pass, and a
// SYM_CYCLES write below the reservations is refused. The model's host check
// decides every case. Once A's ring holds the bound for two tenants the same
// enable is accepted.
void test_arb_enable_refused(Env& env) {
  Multi m(env);
  const int A = 0, B = 1;
  const int sym = 11400;
  const int big[kTen] = {900, 0, 0, 0};
  bring_up_checked(m, 1u << A, sym, [&](int, mtr::TenantCfg& c) {
    c.rsv = 4000;
    c.rate = 100;
    c.cmem_limit = c.cmem_base + m.b.sz.cmem_depth() / 2;
    c.egr_size = 2048;
  }, big);
  if (env.read(kHostBacklog) != 0) env.fail("BACKLOG_CYCLES at 0x028 does not read zero");
  const mtr::TenantCfg a = m.b.cfg[A];
  mtr::TenantCfg& bc = m.b.cfg[B];
  bc = a;
  bc.cmem_base = a.cmem_limit;
  bc.cmem_limit = m.b.sz.cmem_depth();
  bc.egr_base = a.egr_base + a.egr_size;
  bc.egr_size = 512;
  bc.aing_base = a.aing_base + a.aing_size;
  bc.ling_base = a.ling_base + a.ling_size;
  auto size_b = [&](int rsv, int rate) {
    bc.rsv = uint16_t(rsv);
    bc.rate = rate;
    const std::vector<int> q = quanta_of(m.b, 0x3);
    bc.aing_size = mtr::ring_need(m.b.sz, rate, q[B], q[A] + q[B], 2);
    bc.ling_size = bc.aing_size;
    m.b.setup_host(B);
  };
  auto verdict = [&](unsigned enabled, int sym_cycles) { return mtr::host_check(m.b.sz, host_view(m.b, enabled, 0), sym_cycles); };

  // SHARE: B's quantum of 218 leaves A's rate of 100 without its share
  size_b(7000, 8);
  mtr::HostVerdict v = verdict(0x3, sym);
  env.note("model, B at RSV 7000 beside A: " + (v.ok ? std::string("accepted") : v.why));
  if (v.ok || v.why.rfind("tenant 0", 0) != 0) env.fail("the model does not refuse the enable for A's sake, the case is not the one intended");
  if (!verdict(0x2, sym).ok) env.fail("the model refuses B alone, the case does not isolate A");
  expect_refused(m, kHostTenEn, 0x3, 0x3, "enable of B that breaks A's share");

  // RING: A's ring holds the bound for one tenant only
  env.write(kHostTenEn, 0);
  const std::vector<int> q1 = quanta_of(m.b, 1u << A);
  m.b.cfg[A].aing_size = mtr::ring_need(m.b.sz, a.rate, q1[A], q1[A], 1);
  m.b.cfg[A].ling_size = m.b.cfg[A].aing_size;
  m.b.setup_host(A);
  if (!verdict(0x1, sym).ok) env.fail("the model refuses A alone at its smallest ring");
  env.write(kHostTenEn, 0x1);
  size_b(2000, 20);
  v = verdict(0x3, sym);
  env.note("model, B at RSV 2000 beside A with A's ring for one tenant: " + (v.ok ? std::string("accepted") : v.why));
  if (v.ok || v.why.rfind("tenant 0", 0) != 0) env.fail("the model does not refuse the enable for A's ring, the case is not the one intended");
  expect_refused(m, kHostTenEn, 0x3, 0x3, "enable of B that breaks A's ring");

  // SYM_CYCLES below the reservations
  if (verdict(0x1, a.rsv - 1).ok) env.fail("the model accepts SYM_CYCLES below A's reservation");
  expect_refused(m, kHostSymCycles, uint32_t(a.rsv - 1), 0xFF, "SYM_CYCLES below the reservations");

  // ACCEPTED: A's ring for two tenants
  env.write(kHostTenEn, 0);
  const std::vector<int> q2 = quanta_of(m.b, 0x3);
  m.b.cfg[A].aing_size = mtr::ring_need(m.b.sz, a.rate, q2[A], q2[A] + q2[B], 2);
  m.b.cfg[A].ling_size = m.b.cfg[A].aing_size;
  m.b.setup_host(A);
  env.write(kHostTenEn, 0x1);
  v = verdict(0x3, sym);
  if (!v.ok) env.fail("the model refuses the corrected enable: " + v.why);
  const ApbResult r = env.apb(true, kHostTenEn, 0x3);
  if (r.slverr || env.read(kHostTenEn) != 0x3) env.fail("the enable that the model accepts is refused");
  if ((env.read(kHostIrqStatus) >> 1) & 1) env.fail("HOST_IRQ_STATUS bit 1 set by an accepted enable");
}

// DISABLE OF A TENANT WITH ADMITTED JOBS WHILE A 100 MHZ TENANT STREAMS
// F runs one UL job over its carrier per symbol at its peak rate. D runs a
// backlog of jobs, and once all of D's vectors are in it is disabled. D stays
// counted until its last job has its entry, and its egress stays busy until
// its last beat has left on llr_m. Writes of D's RSV and RATE are tried all
// the while, and each is refused or taken as the model's lock has it: RSV
// opens with the last completion entry, RATE with the last beat as well. D's
// jobs all complete with the model's LLRs, and F's packets are bit-identical
// to F alone with no OVERFLOW.
std::vector<std::vector<uint32_t>> run_disable(Env& env, bool with_d) {
  Multi m(env);
  const int D = 0, F = 1;
  const int sym = kFullSize ? 11400 : 3000;
  const int symbols = 3;
  const int f_prbs = kFullSize ? 273 : 32, d_prbs = kFullSize ? 96 : 32;
  const unsigned mask = with_d ? 0x3u : 0x2u;
  const int floor[kTen] = {900, 0, 0, 0};
  bring_up_checked(m, mask, sym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = t == F ? f_prbs : d_prbs;
    c.rsv = uint16_t(t == F ? (kFullSize ? 4000 : 1000) : (kFullSize ? 3000 : 800));
    c.rate = t == F ? 100 : 20;
    c.ul_deadline = uint16_t(2 * sym);
  }, floor);
  env.watchdog_cycles = 20 * uint64_t(sym);
  const int s1 = (env.slot() + 1) & 0xFF;
  mtr::Rng rng_f(env.seed * 97 + 1), rng_d(env.seed * 97 + 2);
  EstJob ef = m.make_est(F, s1, kLay, 0xF, 0, f_prbs, rng_f);
  EstJob ed = m.make_est(D, s1, kLay, 0xF, 0, d_prbs, rng_d);
  m.start_est(F, ef, true);
  if (with_d) m.start_est(D, ed, true);
  m.finish_est({{F, &ef}}, 400000);
  if (with_d) m.finish_est({{D, &ed}}, 400000);
  std::vector<Stream> jobs;
  jobs.reserve(2 * symbols);
  Cues cues;
  Feeder feed(m);
  for (int k = 0; k < symbols; ++k) {
    jobs.push_back(m.make_ul(F, ef, s1, k, 0, f_prbs, mtr::MOD_QAM256, rng_f));
    cues.ul(jobs.back(), s1, k, 16, 100 / 256.0);
    if (with_d) jobs.push_back(m.make_ul(D, ed, s1, k, 0, d_prbs, k % 4, rng_d));
  }
  for (Stream& j : jobs) {
    expect_and_push(m, j);
    if (j.tenant == D) feed.add(&j);
  }
  cues.arm(m);
  auto cue = env.on_strobe;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot == s1 && symbol == 0) feed.set_target(D, 600, cycle + 16);
    cue(slot, symbol, cycle);
  };
  env.sink.stall_prob = 0.10;
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);

  // D is disabled once its last vector is in
  bool disabled = !with_d;
  uint64_t in_since = 0, disabled_at = 0;
  start_logs(env);
  uint64_t next_try = 0;
  // Per register: writes refused, taken, and left unjudged because D's last entry came during them
  struct Tries {
    uint32_t reg;
    const char* name;
    int refused = 0, taken = 0, unjudged = 0;
    uint64_t first_taken = 0;
  };
  Tries tries[2] = {{kHostRsv, "RSV"}, {kHostRate, "RATE"}};
  int split = 0;  // tries with RSV taken and RATE refused
  const uint64_t end = env.cycle() + uint64_t(symbols + 4) * uint64_t(sym);
  auto d_accepted = [&]() {
    size_t n = 0, want = 0;
    for (const Stream& j : jobs) {
      if (j.tenant != D) continue;
      n += j.accepted.size();
      want += j.job.y.size();
    }
    return n == want;
  };
  // One write of each register with its own value. D is live while CQ_COUNT is below its job
  // count, and its egress is busy until two cycles after its last beat (registers section, host
  // page). A write whose access D's last entry may have met is not judged.
  auto try_writes = [&]() {
    const bool done_before = (env.read(tenant_reg(D, kCqCount)) & 0x1F) == uint32_t(symbols);
    bool taken[2] = {false, false}, judged[2] = {false, false};
    uint64_t first_access[2] = {0, 0};
    for (int k = 0; k < 2; ++k) {
      const ApbResult r = env.apb(true, host_tenant_reg(D, tries[k].reg), k == 0 ? m.b.cfg[D].rsv : m.b.cfg[D].rate);
      first_access[k] = r.done_cycle + 1 - uint64_t(r.access_cycles);
      taken[k] = !r.slverr;
      m.b.check_packets();
    }
    const bool live_after = (env.read(tenant_reg(D, kCqCount)) & 0x1F) != uint32_t(symbols);
    const bool d_sent = m.b.expected[D].empty() && !m.b.received_log[D].empty();
    const uint64_t last = d_sent ? m.b.received_log[D].back().last_cycle : 0;
    for (int k = 0; k < 2; ++k) {
      Tries& w = tries[k];
      if (!done_before && !live_after) {
        ++w.unjudged;
        continue;
      }
      judged[k] = true;
      const unsigned busy = d_sent && first_access[k] >= last + 2 ? 0u : 1u << D;
      const mtr::HostTenant h = host_view(m.b, 1u << F, done_before ? 0u : 1u << D, busy)[D];
      const bool locked = mtr::host_reg_locked(h, host_reg_of(w.reg));
      if (taken[k] == locked) {
        env.fail(say("%s of D %s at cycle %llu with D %s and its egress %s, the model %s", w.name,
                     taken[k] ? "taken" : "refused", (unsigned long long)first_access[k], h.live ? "live" : "not live",
                     busy ? "busy" : "empty", locked ? "locks it" : "leaves it open"));
      }
    }
    for (int k = 0; k < 2; ++k) {
      if (taken[k]) {
        ++tries[k].taken;
        if (tries[k].first_taken == 0) tries[k].first_taken = first_access[k];
      } else {
        ++tries[k].refused;
      }
    }
    if (judged[0] && judged[1] && taken[0] && !taken[1]) ++split;
    if (!taken[0] || !taken[1]) {
      const std::vector<uint32_t> log = m.b.read_host_error_log();
      const size_t want = size_t(!taken[0]) + size_t(!taken[1]);
      bool bad = log.size() != want;
      for (uint32_t entry : log) bad = bad || ((entry >> 4) & 0xF) != kElConfig || ((entry >> 8) & 0xFF) != uint32_t(D);
      if (bad) env.fail(say("%zu refused writes of D's registers: %zu host error log entries", want, log.size()));
      if (!((env.read(kHostIrqStatus) >> 1) & 1)) env.fail("refused write of D's registers does not set HOST_IRQ_STATUS bit 1");
      env.write(kHostIrqStatus, 0x3);
    }
  };
  while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
    feed.step();
    env.step();
    m.b.check_packets();
    if (!with_d) continue;
    if (!disabled && !feed.feeding(D) && d_accepted() && in_since == 0) in_since = env.cycle();
    // the last vectors reach D's ring a few cycles after their accept
    if (!disabled && in_since != 0 && env.cycle() >= in_since + 64) {
      env.write(kHostTenEn, 1u << F);
      disabled = true;
      disabled_at = env.cycle();
      env.note(say("D disabled at cycle %llu, antenna ring level %d", (unsigned long long)env.cycle(), ring_levels().level[D][0]));
      env.write(kHostIrqStatus, 0x3);
      m.b.read_host_error_log();
    }
    if (!disabled || tries[1].taken != 0 || env.cycle() < next_try) continue;
    // Tries close together once D's last entry is in, so that the writes meet its last beats
    const bool d_done = (env.read(tenant_reg(D, kCqCount)) & 0x1F) == uint32_t(symbols);
    next_try = env.cycle() + (d_done ? 4 : 40);
    try_writes();
  }
  m.b.drain(2000);
  env.on_strobe = nullptr;
  for (int t = 0; t < kTen; ++t) {
    if (!((mask >> t) & 1)) continue;
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }
  stop_logs();
  if (with_d) {
    if (disabled && tries[1].taken == 0) try_writes();
    int d_choices = 0, d_ops = 0;
    for (const Choice& c : choice_log().choices) d_choices += c.tenant == D && c.cycle > disabled_at ? 1 : 0;
    for (const ArrayEvent& e : array_log().events) d_ops += e.op_tenant == D && e.cycle > disabled_at ? 1 : 0;
    env.note(say("after the disable D was chosen %d times and issued %d ops", d_choices, d_ops));
    for (const Tries& w : tries) {
      env.note(say("D's %s refused %d times, taken %d times from cycle %llu, %d writes unjudged", w.name, w.refused,
                   w.taken, (unsigned long long)w.first_taken, w.unjudged));
      if (w.refused == 0) env.fail(std::string("no write of D's ") + w.name + " was refused, the lock was not exercised");
      if (w.taken == 0) env.fail(std::string("D's ") + w.name + " never took a write");
    }
    env.note(say("last beat of D at cycle %llu, %d tries took RSV and refused RATE",
                 (unsigned long long)(m.b.received_log[D].empty() ? 0 : m.b.received_log[D].back().last_cycle), split));
    if (!disabled) env.fail("D was never disabled");
  }
  const int over = int(env.read(tenant_reg(F, kCntAbort + 4 * mtr::ST_OVERFLOW)));
  if (over) env.fail(say("F: %d OVERFLOW aborts", over));
  env.note("MEASURE " + env.test_name + say(" %s: F antenna ring peak %d of %d", with_d ? "beside D" : "alone",
                                            ring_levels().peak[F][0], m.b.cfg[F].aing_size));
  std::vector<std::vector<uint32_t>> out;
  for (const LlrPacket& p : m.b.received_log[F]) {
    std::vector<uint32_t> words;
    for (const LlrBeat& beat : p.beats) words.insert(words.end(), beat.data, beat.data + kBeatWords);
    words.push_back(uint32_t(p.status));
    out.push_back(words);
  }
  return out;
}

void test_arb_disable_live(Env& env) {
  const auto alone = run_disable(env, false);
  const auto beside = run_disable(env, true);
  if (alone.size() != 3 || beside != alone) env.fail("F's packets beside the disabled tenant differ from F alone");
}

}  // namespace

const std::vector<TestCase>& arb_tests() {
  static const std::vector<TestCase> tests = {
      {"arb_rsv20", test_arb_rsv20},
      {"arb_quantum_one", test_arb_quantum_one},
      {"arb_debt", test_arb_debt},
      {"arb_disable_live", test_arb_disable_live},
      {"arb_enable_refused", test_arb_enable_refused},
      {"arb_zf_boundary", test_arb_zf_boundary},
      {"arb_auto_late", test_arb_auto_late},
      {"arb_auto_late_mmse", test_arb_auto_late_mmse},
      {"arb_strobe_choice", test_arb_strobe_choice},
  };
  return tests;
}


}  // namespace tb
