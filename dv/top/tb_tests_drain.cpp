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

std::vector<uint32_t> packet_words(const LlrPacket& p) {
  std::vector<uint32_t> words;
  for (const LlrBeat& beat : p.beats) words.insert(words.end(), beat.data, beat.data + kBeatWords);
  words.push_back(uint32_t(p.status));
  return words;
}

// TENANT BESIDE AN MMSE BACKLOG
// Tenant A runs ADMM or AUTO jobs, tenant B MMSE jobs that its reservation
// admits in every interval, at the rate that the share check allows beside
// A. In every slot of a run B's antenna ring first fills behind held llr_m
// credits, and B's vectors then arrive at that rate, so B's batches run back
// to back for longer than A's drain bound. A's jobs follow the release of
// B's credits, a_spacing cycles apart. A third tenant C can run ADMM jobs
// beside them in the same way.
constexpr int kA = 0, kB = 1, kC = 2;

struct BacklogPlan {
  int sym = 11400;
  int a_kind = mtr::KIND_AUTO;
  int a_iter = 8;
  int a_prbs = 4;         // PRBs of A's bank and of each of its jobs
  int a_bundle = 1;       // bundle code of A
  int a_budget = 1;       // ADMM budget of an AUTO bank
  int a_jobs = 3;
  int a_spacing = 1500;   // cycles between A's jobs
  int a_rsv = 1900;
  int a_rate = 8;
  int a_ring = 420;
  int b_rsv = 9500;
  int b_prbs = 0;
  int b_jobs_per_symbol = 0;
  int b_symbols = 2;
  int prefill = 1400;     // B's antenna ring level before A's jobs start, none when zero
  int a_mod = -1;         // modulation of A's jobs, -1 for job k at k mod 4
  int b_mod = mtr::MOD_QPSK;
  int a_egr = 0;          // egress partitions in beats, the bring-up's split when zero
  int b_egr = 128;
  double stall = 0.0;     // llr_m TREADY low on this share of cycles
  int c_prbs = 0;         // C's bank and jobs, no C when zero
  int c_bundle = 1;
  int c_iter = 3;
  int c_jobs = 0;
  int c_spacing = 1500;
  int c_rsv = 0;
  int c_rate = 8;
  int c_ring = 0;
  bool paced = false;     // A's and C's vectors at their RATE, else each job in one burst
};

BacklogPlan backlog_plan() {
  BacklogPlan p;
  p.b_prbs = kFullSize ? 263 : 112;
  p.b_jobs_per_symbol = kFullSize ? 3 : 7;
  return p;
}

struct BacklogBench {
  BacklogBench(Env& e, const BacklogPlan& plan, unsigned tenants) : env(e), p(plan), mask(tenants), m(e) {}
  Env& env;
  BacklogPlan p;
  unsigned mask;
  Multi m;
  std::vector<int> quanta;  // of A, B and C, also in a run of fewer of them
  int b_rate = 0;
  double b_per_cycle = 0.0;
};

// One slot of a run: the outcome of the phase and its logs.
struct Phase {
  uint64_t from = 0;       // release of B's credits
  uint64_t busy_for = 0;   // cycles from then on until B's ring first holds less than two batches
  std::vector<Choice> choices;
  std::vector<ArrayEvent> events;
  std::vector<DrainEvent> drain;
  std::vector<AdmmBatch> batches;
  std::vector<Stream> jobs;  // B's jobs, A's jobs, C's jobs
  size_t a_first = 0;        // index of A's first job
  size_t c_first = 0;
  std::vector<int> a_level;  // A's antenna ring level in every cycle from the release on
};

// Reset, host pages and the commit of the tenants of the bench. Both tenants' settings are the
// same whether one or both run, and B declares the most that the share check allows beside A.
void bring_up(BacklogBench& bb) {
  const mtr::Sizes sz = build_sizes();
  const BacklogPlan& p = bb.p;
  const int q_a = mtr::turn_quantum(p.a_rsv), q_b = mtr::turn_quantum(p.b_rsv);
  const int q_c = p.c_prbs ? mtr::turn_quantum(p.c_rsv) : 0;
  bb.b_rate = 256 * q_b / (q_a + q_b + q_c);
  const int b_vectors = 12 * p.b_prbs * p.b_jobs_per_symbol;
  bb.b_per_cycle = double(b_vectors) / p.sym;
  if (bb.b_per_cycle * 256.0 > bb.b_rate)
    bb.env.fatal(say("B's jobs need %d vectors per symbol, more than its RATE %d allows", b_vectors, bb.b_rate));
  bb.quanta.assign(kTen, 0);
  bb.quanta[kA] = q_a;
  bb.quanta[kB] = q_b;
  bb.quanta[kC] = q_c;

  bb.m.several_per_symbol = true;
  mtr::Desc est[kTen];
  est[kA].type = est[kB].type = mtr::JOB_EST;
  est[kA].nprb = p.a_prbs;
  est[kA].kind = p.a_kind;
  est[kA].layers = est[kB].layers = kLay;
  est[kB].nprb = p.b_prbs;
  est[kB].kind = mtr::KIND_MMSE;
  est[kC].type = mtr::JOB_EST;
  est[kC].nprb = p.c_prbs;
  est[kC].kind = mtr::KIND_ADMM;
  est[kC].layers = kLay;
  const int floor[kTen] = {p.a_ring, sz.aing_depth() - p.a_ring - p.c_ring, p.c_ring, 0};
  bring_up_checked(bb.m, bb.mask, p.sym, [&](int t, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.ul_deadline = uint16_t(std::min(2 * p.sym, 65535));
    if (t == kA) {
      c.nprb = p.a_prbs;
      c.bundle = p.a_bundle;
      c.rsv = uint16_t(p.a_rsv);
      c.rate = p.a_rate;
      c.admm_budget = p.a_kind == mtr::KIND_AUTO ? p.a_budget : 0;
      c.auto_thr = 0x7FFFFFFF;
      if (p.a_egr) c.egr_size = p.a_egr;
    } else {
      c.nprb = p.b_prbs;
      c.rsv = uint16_t(p.b_rsv);
      c.rate = bb.b_rate;
      // a small egress partition fills while B's credits are held, so B's ring can fill behind it
      c.egr_size = p.b_egr;
    }
    if (t == kC) {
      c.nprb = p.c_prbs;
      c.bundle = p.c_bundle;
      c.rsv = uint16_t(p.c_rsv);
      c.rate = p.c_rate;
    }
    // the partitions follow once every tenant of the run has its settings
    if ((bb.mask >> (t + 1)) == 0) cmem_partitions(bb.m, p.c_prbs ? 0x7 : 0x3, est);
  }, floor);
  const char* kinds[4] = {"MMSE", "ADMM", "AUTO", "ZF"};
  bb.env.note(say("symbol %d cycles; A: %s K = %d, %d jobs of %d PRBs, RSV %d, RATE %d, rings of %d at %d", p.sym,
                  kinds[p.a_kind & 3], p.a_iter, p.a_jobs, p.a_prbs, p.a_rsv, p.a_rate, bb.m.b.cfg[kA].aing_size,
                  bb.m.b.cfg[kA].aing_base));
  bb.env.note(say("B: MMSE, %d jobs of %d PRBs per symbol (%d vectors, %.3f per cycle), RSV %d, RATE %d, rings of %d at %d",
                  p.b_jobs_per_symbol, p.b_prbs, b_vectors, bb.b_per_cycle, p.b_rsv, bb.b_rate, bb.m.b.cfg[kB].aing_size,
                  bb.m.b.cfg[kB].aing_base));
  if (p.c_prbs)
    bb.env.note(say("C: ADMM K = %d, %d jobs of %d PRBs, RSV %d, RATE %d, rings of %d at %d", p.c_iter, p.c_jobs, p.c_prbs,
                    p.c_rsv, p.c_rate, bb.m.b.cfg[kC].aing_size, bb.m.b.cfg[kC].aing_base));
  bb.env.note(say("host page accepts: TEN_EN 0x%x", bb.env.read(kHostTenEn)));
}

// Jobs of slot s: the EST jobs, B's jobs of b_symbols symbols and A's jobs, pushed once the
// model's admission accepts them; then B's prefill and release and A's jobs after it. each_cycle
// runs in every cycle of the main loop with the release cycle (0 before it), and A's vectors stop
// from the first cycle in which it returns true.
Phase run_phase(BacklogBench& bb, int s, uint64_t seed, const std::function<bool(uint64_t)>& each_cycle = {}) {
  Env& env = bb.env;
  Multi& m = bb.m;
  const BacklogPlan& p = bb.p;
  const bool with_a = (bb.mask >> kA) & 1, with_b = (bb.mask >> kB) & 1, with_c = (bb.mask >> kC) & 1;
  Phase out;
  env.watchdog_cycles = 4 * uint64_t(p.sym);
  mtr::Rng rng_a(seed * 977 + 1), rng_b(seed * 977 + 2), rng_c(seed * 977 + 3);
  EstJob ea = m.make_est(kA, s, kLay, 0xF, 0, p.a_prbs, rng_a, p.a_kind);
  EstJob eb = m.make_est(kB, s, kLay, 0xF, 0, p.b_prbs, rng_b, mtr::KIND_MMSE);
  EstJob ec = m.make_est(kC, s, kLay, 0xF, 0, std::max(1, p.c_prbs), rng_c, mtr::KIND_ADMM);
  if (with_a) m.start_est(kA, ea, true);
  if (with_b) m.start_est(kB, eb, true);
  if (with_c) m.start_est(kC, ec, true);
  std::vector<std::pair<int, EstJob*>> built;
  if (with_a) built.push_back({kA, &ea});
  if (with_b) built.push_back({kB, &eb});
  if (with_c) built.push_back({kC, &ec});
  m.finish_est(built, 400000);
  if (with_a && p.a_kind == mtr::KIND_AUTO) {
    for (bool admm : ea.bank.admm) {
      if (!admm) env.fatal("A's AUTO bank has a group built as MMSE, the test needs ADMM groups only");
    }
  }

  out.jobs.reserve(size_t(p.a_jobs + p.c_jobs + p.b_symbols * p.b_jobs_per_symbol));
  for (int k = 0; k < p.b_symbols; ++k) {
    for (int n = 0; n < p.b_jobs_per_symbol; ++n)
      out.jobs.push_back(m.make_ul(kB, eb, s, k, 0, p.b_prbs, p.b_mod, rng_b));
  }
  out.a_first = out.jobs.size();
  for (int k = 0; k < p.a_jobs; ++k)
    out.jobs.push_back(m.make_ul(kA, ea, s, k % kSymsPerSlot, 0, p.a_prbs, p.a_mod < 0 ? k % 4 : p.a_mod, rng_a, p.a_iter));
  out.c_first = out.jobs.size();
  for (int k = 0; k < p.c_jobs; ++k) out.jobs.push_back(m.make_ul(kC, ec, s, k % kSymsPerSlot, 0, p.c_prbs, (k + 1) % 4, rng_c, p.c_iter));
  mtr::AdmitState admit[kTen];
  for (mtr::AdmitState& a : admit) {
    a.slot = env.slot();
    a.sym = env.symbol();
  }
  Feeder feed(m);
  for (Stream& j : out.jobs) {
    if (!((bb.mask >> j.tenant) & 1)) continue;
    push_admitted(m, j, admit[j.tenant]);
    if (j.tenant == kB) feed.add(&j);
  }
  if (with_b) print_admission(env, "B", admit[kB], p.b_rsv);
  if (with_a) print_admission(env, "A", admit[kA], p.a_rsv);
  if (with_c) print_admission(env, "C", admit[kC], p.c_rsv);

  uint64_t ref = 0;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot == s && symbol == 0 && ref == 0) ref = cycle;
  };
  start_logs(env);
  ring_levels().clear_peaks();
  env.advance_to((s - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  const uint64_t end = env.cycle() + uint64_t(p.b_symbols + std::max(p.a_jobs, p.c_jobs) + 4) * uint64_t(p.sym);
  const int b_ring = m.b.cfg[kB].aing_size;
  env.sink.stall_prob = p.stall;
  while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
    if (ref != 0 && out.from == 0 && env.cycle() == ref + 16) {
      env.sink.hold_credits[kB] = p.prefill > 0;
      feed.set_target(kB, p.prefill, env.cycle());
    }
    // B alone releases at the same level, so that its stimulus is the same in both runs
    if (ref != 0 && out.from == 0 && env.cycle() > ref + 16 &&
        (ring_levels().level[kB][0] >= p.prefill - 16 || (!with_b && env.cycle() == ref + 2000))) {
      env.sink.hold_credits[kB] = false;
      out.from = env.cycle();
      feed.set_target(kB, b_ring - 64, out.from);
      feed.set_rate(kB, bb.b_per_cycle);
      for (int k = 0; k < p.a_jobs && with_a; ++k) feed.add(&out.jobs[out.a_first + size_t(k)], out.from + 16 + uint64_t(k * p.a_spacing));
      feed.set_target(kA, m.b.cfg[kA].aing_size - 16, out.from);
      if (p.paced) {
        feed.set_rate(kA, p.a_rate / 256.0);
        feed.set_rate(kC, p.c_rate / 256.0);
      }
      for (int k = 0; k < p.c_jobs && with_c; ++k) feed.add(&out.jobs[out.c_first + size_t(k)], out.from + 16 + uint64_t(k * p.c_spacing));
      feed.set_target(kC, m.b.cfg[kC].aing_size - 16, out.from);
    }
    if (out.from != 0 && out.busy_for == 0 && ring_levels().level[kB][0] < 2 * mtr::batch_hold(m.b.sz))
      out.busy_for = env.cycle() - out.from;
    if (out.from != 0) out.a_level.push_back(ring_levels().level[kA][0]);
    if (each_cycle && each_cycle(out.from)) {
      feed.set_target(kA, 0);
      env.ant.flush_tenant(kA);
    }
    feed.step();
    env.step();
    m.b.check_packets();
  }
  m.b.drain(4000);
  env.on_strobe = nullptr;
  env.sink.stall_prob = 0.0;
  stop_logs();
  if (out.from == 0) env.fatal("B's ring did not fill behind its held credits");
  out.choices = choice_log().choices;
  out.events = array_log().events;
  out.drain = drain_log().events;
  std::vector<std::string> problems;
  out.batches = admm_batches(drain_log(), mtr::tiles(m.b.sz), &problems);
  for (const std::string& text : problems) env.fail("drain probe: " + text);
  return out;
}

// B back to back, that is with two batches in its ring, for longer than the bound of A's drains,
// or the test shows nothing.
void check_backlog(Env& env, const Phase& ph, uint64_t bound) {
  env.note("MEASURE " + env.test_name + say(": B holds two batches for %llu cycles after the release of its credits, drain bound %llu",
                                            (unsigned long long)ph.busy_for, (unsigned long long)bound));
  if (ph.busy_for <= bound) env.fail("B's backlog ran out before the drain bound, the test cannot show a drain wait");
}

// A's antenna ring peak against its bound with its own load; B's ring was filled behind its own credits.
void check_a_ring(BacklogBench& bb, const Phase& ph) {
  const mtr::Sizes sz = build_sizes();
  MixRings rings;
  rings.quanta = bb.quanta;
  int sum_q = 0;
  for (int q : bb.quanta) sum_q += q;
  for (int t = 0; t < kTen; ++t) {
    rings.need.push_back(t < 2 ? mtr::ring_need(sz, bb.m.b.cfg[t].rate, bb.quanta[size_t(t)], sum_q, 2) : 0);
    rings.entries.push_back(t < 2 ? bb.m.b.cfg[t].aing_size : 0);
  }
  std::vector<int> rates;
  for (int t = 0; t < kTen; ++t) rates.push_back(bb.m.b.cfg[t].rate);
  std::vector<mtr::OwnLoad> own(kTen);
  own[kA] = mtr::own_load(sz, ph.jobs[ph.a_first].job.desc, bb.m.b.cfg[kA]);
  report_ring_peaks(bb.env, sz, rings, rates, 1u << kA, 1u << kA, 0, own);
  bb.env.note("MEASURE " + bb.env.test_name + say(": B antenna ring peak %d of a partition of %d, filled to %d behind held credits",
                                                  ring_levels().peak[kB][0], bb.m.b.cfg[kB].aing_size, bb.p.prefill));
}

// AUTO TENANT BESIDE A LONG MMSE BACKLOG
// A runs AUTO at K = 8 with every group built as ADMM, three 4-PRB jobs, so
// that each job is one ADMM batch whose drain ends the job. Every ADMM batch
// of A must drain within the drain bound while B is back to back, every job
// of both tenants must match the model with no abort, and A's ring peak must
// stay within its bound.
void test_arb_auto_drain(Env& env) {
  const mtr::Sizes sz = build_sizes();
  BacklogBench bb(env, backlog_plan(), 0x3);
  bring_up(bb);
  const int s1 = (env.slot() + 1) & 0xFF;
  const Phase ph = run_phase(bb, s1, env.seed);
  for (int t : {kA, kB}) {
    bb.m.b.check_completions(t, 40000);
    check_clean(bb.m, t);
  }
  check_backlog(env, ph, mtr::drain_wait_bound(sz, bb.quanta, kA, 48));
  const DrainWaits w = check_drain_waits(env, "A beside B's backlog", ph.batches, kA, bb.quanta);
  if (w.batches != bb.p.a_jobs) env.fail(say("A drained %d ADMM batches, its %d jobs have one each", w.batches, bb.p.a_jobs));
  for (const AdmmBatch& b : ph.batches) {
    if (b.tenant == kA && b.last_out != 0)
      env.note(say("A's batch of job %d: last tile op %llu, last final vector %llu, demapped %llu", b.jid,
                   (unsigned long long)b.last_tile, (unsigned long long)b.last_final, (unsigned long long)b.last_out));
  }
  check_a_ring(bb, ph);
}

// END OF AN ADMM JOB
// A runs ADMM at K = 1 on jobs of 5 PRBs with 4-PRB bundles, a batch of 48
// vectors and one of 12. The small batch's own ops cannot drain the large
// one, so both slots still drain when the job's last tile op issues while
// B is back to back. The job's last LLRs must reach dm_io_valid within
// TILE_RT + 2 cycles and two drain turns of the model from that tile op.
// The test runs at full size only: at 8 antennas and 4 layers two drain
// turns allow more than the 2,048 ring entries and 16 queued jobs of B keep
// its batches back to back.
void test_arb_drain_job_end(Env& env) {
  const mtr::Sizes sz = build_sizes();
  BacklogPlan p = backlog_plan();
  p.a_kind = mtr::KIND_ADMM;
  p.a_iter = 1;
  p.a_prbs = 5;
  p.a_jobs = 3;
  p.a_spacing = 1200;
  BacklogBench bb(env, p, 0x3);
  bring_up(bb);
  const int s1 = (env.slot() + 1) & 0xFF;
  const Phase ph = run_phase(bb, s1, env.seed);
  for (int t : {kA, kB}) {
    bb.m.b.check_completions(t, 40000);
    check_clean(bb.m, t);
  }
  check_backlog(env, ph, mtr::job_end_drain_bound(sz, bb.quanta, kA, 48, 12));

  // The last two batches of every job of A: the job's last tile op, both slots still draining
  // then, and the last final vector of the job on dm_io_valid
  int jobs = 0, two_draining = 0;
  int64_t longest = -1;
  uint64_t allowed = 0;
  for (size_t k = 0; k + 1 < ph.batches.size(); ++k) {
    const AdmmBatch& older = ph.batches[k];
    if (older.tenant != kA || older.dropped) continue;
    size_t n = k + 1;
    while (n < ph.batches.size() && ph.batches[n].tenant != kA) ++n;
    if (n >= ph.batches.size()) break;
    const AdmmBatch& last = ph.batches[n];
    if (!last.last_of_job || last.jid != older.jid) continue;
    ++jobs;
    if (last.last_tile == 0 || last.last_out == 0 || older.last_out == 0) {
      env.fail(say("job %d of A: its last two batches did not both drain", last.jid));
      continue;
    }
    if (older.last_final > last.last_tile) ++two_draining;
    const int64_t wait = int64_t(std::max(last.last_out, older.last_out)) - int64_t(last.last_tile);
    const uint64_t bound = mtr::job_end_drain_bound(sz, bb.quanta, kA, older.nvec, last.nvec);
    env.note(say("job %d of A: last tile op %llu, older batch drained at %llu, last LLRs on dm_io_valid %llu cycles after it, bound %llu",
                 last.jid, (unsigned long long)last.last_tile, (unsigned long long)older.last_out, (long long)wait,
                 (unsigned long long)bound));
    if (wait > longest) {
      longest = wait;
      allowed = bound;
    }
    if (wait > int64_t(bound))
      env.fail(say("job %d of A ends %lld cycles after its last tile op, the model allows %llu", last.jid, (long long)wait,
                   (unsigned long long)bound));
  }
  env.note("MEASURE " + env.test_name + say(": %d jobs of A, %d ending with both slots draining, longest job end %lld cycles, bound %llu",
                                            jobs, two_draining, (long long)longest, (unsigned long long)allowed));
  if (jobs != p.a_jobs) env.fail(say("%d jobs of A ended with two ADMM batches, %d expected", jobs, p.a_jobs));
  if (two_draining == 0) env.fail("no job of A ended with both slots draining, the case was not reached");
}

// EGRESS ROOM AND THE DRAIN OFFER
// T runs ADMM at K = 2 on eight one-batch jobs of 4 PRBs at 256-QAM, all
// of whose vectors come as soon as the jobs bind, beside B, whose MMSE jobs
// at 256-QAM load llr_m, with llr_m TREADY low on 10% of cycles. A batch of
// T needs 72 beats and EGR_SLACK 8. With an egress partition of 152 beats
// the next batch always fits the whole partition beside the undrained one,
// so T's next batch waits for room alone and T must offer no drain for it.
// With 100 beats it never fits beside an undrained batch, so T must offer
// egress turns, and every job must still complete. A drain turn counts as
// an egress turn when T held fewer than two ADMM slots and its next batch's
// vectors were in its ring two and eight cycles before the choice.
void test_arb_drain_egress(Env& env) {
  const mtr::Sizes sz = build_sizes();
  const int batch = 48;
  for (int partition : {152, 100}) {
    BacklogPlan p = backlog_plan();
    p.a_kind = mtr::KIND_ADMM;
    p.a_iter = 2;
    p.a_prbs = 4;
    p.a_jobs = 8;
    p.a_spacing = 0;
    p.a_mod = mtr::MOD_QAM256;
    p.a_egr = partition;
    p.b_prbs = kFullSize ? 273 : 104;
    p.b_jobs_per_symbol = kFullSize ? 2 : 5;
    p.b_mod = mtr::MOD_QAM256;
    p.b_egr = 1024;
    p.prefill = 0;
    p.stall = 0.10;
    BacklogBench bb(env, p, 0x3);
    bring_up(bb);
    const int s1 = (env.slot() + 1) & 0xFF;
    const Phase ph = run_phase(bb, s1, env.seed + uint64_t(partition));
    for (int t : {kA, kB}) {
      bb.m.b.check_completions(t, 40000);
      check_clean(bb.m, t);
    }
    const std::string part = say("T at %d beats", partition);

    // T's batch choices and drained batches, for the slots T holds at a cycle
    const std::vector<uint64_t> turns = drain_turns(kA, ph.choices);
    std::vector<uint64_t> chosen, drained;
    for (const Choice& c : ph.choices) {
      if (c.tenant == kA && !std::binary_search(turns.begin(), turns.end(), c.cycle)) chosen.push_back(c.cycle);
    }
    for (const AdmmBatch& b : ph.batches) {
      if (b.tenant == kA && b.last_final) drained.push_back(b.last_final);
    }
    std::sort(drained.begin(), drained.end());
    auto held = [&](uint64_t c) {
      return int(std::lower_bound(chosen.begin(), chosen.end(), c) - chosen.begin()) -
             int(std::upper_bound(drained.begin(), drained.end(), c) - drained.begin());
    };
    auto level = [&](uint64_t c) { return c >= ph.from && c - ph.from < ph.a_level.size() ? ph.a_level[c - ph.from] : 0; };
    int egress_turns = 0;
    for (uint64_t c : turns) {
      const bool last = chosen.empty() || c > chosen.back();
      if (!last && held(c - 2) < 2 && level(c - 2) >= batch && level(c - 8) >= batch) {
        ++egress_turns;
        env.note(part + say(": drain turn at cycle %llu with %d slot held and %d vectors in T's ring", (unsigned long long)c,
                            held(c - 2), level(c - 2)));
      }
    }
    int jobs_done = 0;
    for (const AdmmBatch& b : ph.batches) jobs_done += b.tenant == kA && b.last_of_job && b.last_out ? 1 : 0;
    env.note("MEASURE " + env.test_name + say(": %s, %d drain turns of T, %d of them for egress, %d of %d jobs drained", part.c_str(),
                                              int(turns.size()), egress_turns, jobs_done, p.a_jobs));
    if (jobs_done != p.a_jobs) env.fail(part + say(": %d of T's %d jobs drained their last vector", jobs_done, p.a_jobs));
    if (partition == 152 && egress_turns > 0)
      env.fail(part + say(": %d drain turns offered while only egress room held T's next batch", egress_turns));
    if (partition == 100 && egress_turns == 0)
      env.fail(part + ": no drain turn offered while T's next batch could not fit its whole partition");
  }
  (void)sz;
}

// ADMM TENANT BESIDE ANOTHER ADMM TENANT THAT HOLDS THE TILE SHADOW SET
// T runs ADMM at K = 3 on a 24-PRB carrier (48 at full size) and U ADMM at
// K = 8 on the layout size's 40 MHz tenant (12 PRBs, 36 at full size), one
// job per symbol at their rates, beside M, whose MMSE jobs fill its
// reservation and whose ring is kept full, so that no demapper cycle is
// free for long. U's long tile phases keep the tile shadow set, so T's next
// batch of the same job waits with a free slot, and its own ops will drain
// the batch before it. T must then offer no drain turn: at most two drain
// turns per job of T (the job's end), no abort of any tenant, and T's
// packets the same as T alone.
struct CoverRun {
  std::vector<std::vector<uint32_t>> t_packets;
  int most_turns = 0;  // drain turns of one job of T
  int turns = 0;
};

CoverRun run_cover(Env& env, unsigned mask) {
  const mtr::Sizes sz = build_sizes();
  const int T = 0, U = 1, M = 2;
  const int sym = kFullSize ? 11400 : 3000;
  const int symbols = 3;
  const int prbs[3] = {kFullSize ? 48 : 24, kFullSize ? 36 : 12, kFullSize ? 96 : 48};
  const int m_jobs = kFullSize ? 2 : 2;  // of M per symbol
  const int kind[3] = {mtr::KIND_ADMM, mtr::KIND_ADMM, mtr::KIND_MMSE};
  const int iter[3] = {3, 8, 1};
  Multi m(env);
  std::vector<int> rsv(kTen, 0), rates(kTen, 0);
  mtr::Desc est[kTen];
  for (int t = 0; t < 3; ++t) {
    mtr::TenantCfg c;
    mtr::Desc d;
    d.nprb = prbs[t];
    d.kind = kind[t];
    d.iter = iter[t];
    d.layers = kLay;
    const int jobs_per_symbol = t == M ? m_jobs : 1;
    rsv[size_t(t)] = jobs_per_symbol * int(mtr::job_cost(sz, d, c)) + 32;
    rates[size_t(t)] = int(std::ceil(256.0 * 12 * prbs[t] * jobs_per_symbol / (t == M ? sym : 0.5 * sym)));
    est[t] = d;
    est[t].type = mtr::JOB_EST;
  }
  fit_shares(sz, rsv, rates, 0x7);
  const int floor[kTen] = {12 * prbs[0] + 64, 12 * prbs[1] + 64, 12 * prbs[2] + 64, 0};
  bring_up_checked(m, mask, sym, [&](int t, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = prbs[t];
    c.rsv = uint16_t(rsv[size_t(t)]);
    c.rate = rates[size_t(t)];
    c.ul_deadline = uint16_t(sym);
    if (t == M || (mask >> M) == 0) {
      int base = 0;
      for (int u = 0; u < 3; ++u) {
        const int words = mtr::bank_words(m.b.sz, est[u], m.b.cfg[u]);
        m.b.cfg[u].cmem_base = base;
        m.b.cfg[u].cmem_limit = base + 2 * words;
        base += 2 * words;
      }
    }
  }, floor);
  env.watchdog_cycles = 10 * uint64_t(sym);
  const int s1 = (env.slot() + 1) & 0xFF;
  std::vector<mtr::Rng> rng;
  for (int t = 0; t < 3; ++t) rng.emplace_back(env.seed * 6151ull + uint64_t(t));
  std::vector<EstJob> banks;
  banks.reserve(3);
  std::vector<std::pair<int, EstJob*>> built;
  for (int t = 0; t < 3; ++t) banks.push_back(m.make_est(t, s1, kLay, 0xF, 0, prbs[t], rng[size_t(t)], kind[t]));
  for (int t = 0; t < 3; ++t) {
    if (!((mask >> t) & 1)) continue;
    m.start_est(t, banks[size_t(t)], true);
    built.push_back({t, &banks[size_t(t)]});
  }
  m.finish_est(built, 400000);

  std::vector<Stream> jobs;
  jobs.reserve(size_t((2 + m_jobs) * symbols));
  Cues cues;
  mtr::AdmitState admit[kTen];
  for (mtr::AdmitState& a : admit) {
    a.slot = env.slot();
    a.sym = env.symbol();
  }
  m.several_per_symbol = true;
  for (int k = 0; k < symbols; ++k) {
    for (int t = 0; t < 3; ++t) {
      for (int n = 0; n < (t == M ? m_jobs : 1); ++n) {
        jobs.push_back(m.make_ul(t, banks[size_t(t)], s1, k, 0, prbs[t], (k + t + n) % 4, rng[size_t(t)], iter[t]));
        if (((mask >> t) & 1) && t != M) cues.ul(jobs.back(), s1, k, uint64_t(16 + 3 * t), rates[size_t(t)] / 256.0);
      }
    }
  }
  Feeder feed(m);
  for (Stream& j : jobs) {
    if (!((mask >> j.tenant) & 1)) continue;
    push_admitted(m, j, admit[j.tenant]);
    if (j.tenant == M) feed.add(&j);
  }
  cues.arm(m);
  auto cue = env.on_strobe;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot == s1 && symbol == 0) feed.set_target(M, 2 * mtr::batch_hold(sz) + 16, cycle + 16);
    cue(slot, symbol, cycle);
  };
  start_logs(env);
  env.advance_to((s1 - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  const uint64_t end = env.cycle() + uint64_t(symbols + 3) * uint64_t(sym);
  while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
    feed.step();
    env.step();
    m.b.check_packets();
  }
  m.b.drain(4000);
  env.on_strobe = nullptr;
  stop_logs();
  for (int t = 0; t < 3; ++t) {
    if (!((mask >> t) & 1)) continue;
    m.b.check_completions(t, 20000);
    check_clean(m, t);
  }

  // Drain turns of T, each counted against the job of the batch it drains
  CoverRun out;
  std::vector<std::string> problems;
  const std::vector<AdmmBatch> batches = admm_batches(drain_log(), mtr::tiles(sz), &problems);
  for (const std::string& text : problems) env.fail("drain probe: " + text);
  const std::vector<uint64_t> turns = drain_turns(T, choice_log().choices);
  std::map<int, int> per_job;
  for (uint64_t c : turns) {
    int jid = -1;
    for (const AdmmBatch& b : batches) {
      if (b.tenant == T && !b.dropped && b.last_tile && b.last_tile < c && (b.last_final == 0 || b.last_final > c)) {
        jid = b.jid;
        break;
      }
    }
    if (jid < 0) env.fail(say("drain turn of T at cycle %llu with no draining batch of T", (unsigned long long)c));
    ++per_job[jid];
  }
  out.turns = int(turns.size());
  for (const auto& j : per_job) out.most_turns = std::max(out.most_turns, j.second);
  for (const LlrPacket& pk : m.b.received_log[T]) out.t_packets.push_back(packet_words(pk));
  if ((mask >> U) & 1) {
    int u_batches = 0;
    for (const AdmmBatch& b : batches) u_batches += b.tenant == U ? 1 : 0;
    env.note(say("beside U (%d ADMM batches of U) and M: %d drain turns of T, at most %d for one job", u_batches, out.turns,
                 out.most_turns));
  }
  check_drain_waits(env, (mask >> U) & 1 ? "T beside U and M" : "T alone", batches, T, quanta_of(m.b, mask));
  return out;
}

void test_arb_admm_cover(Env& env) {
  const CoverRun alone = run_cover(env, 0x1);
  const CoverRun beside = run_cover(env, 0x7);
  env.note("MEASURE " + env.test_name + say(": %d drain turns of T beside U and M, at most %d for one job, %d alone", beside.turns,
                                            beside.most_turns, alone.turns));
  if (beside.most_turns > 2) env.fail(say("a job of T took %d drain turns, the end of a job needs at most two", beside.most_turns));
  if (beside.t_packets != alone.t_packets) env.fail("T's packets beside U and M differ from T alone");
  if (alone.t_packets.empty()) env.fail("T sent no packet");
}

// SOFT RESET IN A DRAIN TURN
// A runs AUTO as in arb_auto_drain beside B's backlog. A first run finds the
// choices of A's drain turns. The same stimulus then runs twice more, with a
// soft reset of A (HOST_TEN_RST) whose csr_ten_rst pulse falls in the middle
// of A's first drain turn, and with one that falls on the cycle of that
// turn's choice. After each reset A builds a new bank and runs a new AUTO job
// in the next slot, again beside B's backlog, which must drain through a
// drain turn and match the model. B's packets must be the same in every run
// and in a run of B alone.
// Cycles are counted from the release of B's credits in the first slot, which comes at the same
// point of every run.
struct ResetRun {
  std::vector<std::vector<uint32_t>> b_packets;
  std::vector<uint64_t> turns;        // A's drain turns of the first slot
  std::vector<DrainEvent> drain;      // drain log of the first slot
  uint64_t reset_write = 0;           // cycle the HOST_TEN_RST write started
  uint64_t reset_pulse = 0;           // csr_ten_rst of A
  int second_turns = 0;               // A's drain turns in the second slot
};

ResetRun run_reset(Env& env, unsigned mask, int64_t reset_at) {
  // reset_at and every cycle of the result count from the release in the first slot
  BacklogPlan p = backlog_plan();
  p.a_jobs = 2;
  BacklogBench bb(env, p, mask);
  bring_up(bb);
  ResetRun out;
  const bool with_a = (mask >> kA) & 1;
  const int s1 = (env.slot() + 1) & 0xFF;
  bool reset_done = false;
  uint32_t drops = 0;  // of A up to the end of its reset, from vectors that met no job
  const Phase first = run_phase(bb, s1, env.seed, [&](uint64_t from) {
    if (reset_at < 0 || reset_done || from == 0 || env.cycle() != from + uint64_t(reset_at)) return reset_done;
    reset_done = true;
    out.reset_write = env.cycle() - from;
    bb.m.b.scored[kA] = false;
    bb.m.b.expected[kA].clear();
    bb.m.b.completions[kA].clear();
    env.write(kHostTenRst, 1u << kA);
    return true;
  });
  for (const DrainEvent& e : first.drain) {
    if (e.kind == kDrainReset && e.tenant == kA && out.reset_pulse == 0 && e.cycle >= first.from)
      out.reset_pulse = e.cycle - first.from;
  }
  for (uint64_t c : drain_turns(kA, first.choices)) out.turns.push_back(c - first.from);
  for (DrainEvent e : first.drain) {
    if (e.cycle < first.from) continue;
    e.cycle -= first.from;
    out.drain.push_back(e);
  }
  bb.m.b.check_completions(kB, 40000);
  if (with_a && reset_at < 0) bb.m.b.check_completions(kA, 40000);

  // After a reset A's entries are all RESET and its banks empty, so it starts again with a new bank
  if (reset_at >= 0) {
    if (!reset_done) env.fail("the soft reset of A was not written");
    int late = 0;
    for (const DrainEvent& e : out.drain) late += e.kind == kDrainFinal && e.tenant == kA && e.cycle > out.reset_pulse + 1 ? 1 : 0;
    if (late) env.fail(say("%d final vectors of A sent after the cycle that follows its csr_ten_rst", late));
    env.wait_until([&] { return (env.read(kHostTenRst) & 1) == 0; }, 200, "end of the soft reset");
    const int popped = bb.m.pop_all(kA);
    env.note(say("A's soft reset at cycle %llu, %d entries popped", (unsigned long long)out.reset_pulse, popped));
    bb.m.banks[kA].reset();
    drops = env.read(tenant_reg(kA, kCntDrop));
    bb.m.b.received_log[kA].clear();
    env.sink.packets[kA].clear();
    bb.m.b.scored[kA] = true;
  }
  const Phase second = run_phase(bb, (s1 + 1) & 0xFF, env.seed + 1);
  out.second_turns = int(drain_turns(kA, second.choices).size());
  for (int t : {kA, kB}) {
    if (!((mask >> t) & 1)) continue;
    bb.m.b.check_completions(t, 40000);
    if (t == kB || reset_at < 0) {
      check_clean(bb.m, t);
      continue;
    }
    // A's vectors that were on their way at the reset are dropped, and none after it
    const uint32_t now = env.read(tenant_reg(kA, kCntDrop));
    env.note(say("A: %u vectors dropped at its soft reset", drops));
    if (now != drops) env.fail(say("A dropped %u vectors after its soft reset", now - drops));
    for (int st = 1; st < 8; ++st) {
      const uint32_t n = env.read(tenant_reg(kA, kCntAbort + 4 * uint32_t(st)));
      if (st != mtr::ST_RESET && n != 0) env.fail(say("A: CNT_ABORT_%d %u", st, n));
    }
  }
  if (with_a) check_drain_waits(env, reset_at >= 0 ? "A after its soft reset" : "A", second.batches, kA, bb.quanta);
  for (const LlrPacket& pk : bb.m.b.received_log[kB]) out.b_packets.push_back(packet_words(pk));
  return out;
}

void test_arb_drain_reset(Env& env) {
  const ResetRun alone = run_reset(env, 1u << kB, -1);
  const ResetRun learn = run_reset(env, 0x3, -1);
  if (learn.b_packets != alone.b_packets) env.fail("B's packets beside A differ from B alone");
  if (learn.turns.empty()) env.fatal("A was given no drain turn beside B's backlog, the reset cannot be placed in one");
  const uint64_t turn = learn.turns.front();
  env.note(say("A's first drain turn chosen %llu cycles after the release of B's credits", (unsigned long long)turn));

  // The write-to-pulse latency, from a write placed well before the turn
  if (turn < 600) env.fatal("A's first drain turn comes too soon after the release to place a write before it");
  const ResetRun probe = run_reset(env, 0x3, int64_t(turn) - 400);
  if (probe.reset_pulse == 0) env.fatal("no csr_ten_rst of A seen after the HOST_TEN_RST write");
  const int64_t latency = int64_t(probe.reset_pulse) - int64_t(probe.reset_write);
  env.note(say("csr_ten_rst follows the start of the HOST_TEN_RST write by %lld cycles", (long long)latency));
  if (probe.b_packets != alone.b_packets) env.fail("B's packets beside A's early reset differ from B alone");

  struct Case {
    const char* what;
    int64_t pulse;
  };
  // The middle of the turn: the final vector of A halfway through those that leave after the choice
  std::vector<uint64_t> finals;
  for (const DrainEvent& e : learn.drain) {
    if (e.kind != kDrainFinal || e.tenant != kA || e.cycle <= turn) continue;
    finals.push_back(e.cycle);
    if (e.extra & 2) break;
  }
  if (finals.size() < 2) env.fatal("A's drain turn sent fewer than two final vectors, the reset cannot fall inside it");
  const uint64_t middle = finals[finals.size() / 2];
  env.note(say("A's drain turn sends %d final vectors from cycle %llu to %llu", int(finals.size()),
               (unsigned long long)finals.front(), (unsigned long long)finals.back()));
  const Case cases[2] = {{"in the middle of a drain turn", int64_t(middle)}, {"on the cycle of the choice", int64_t(turn)}};
  for (const Case& c : cases) {
    const ResetRun r = run_reset(env, 0x3, c.pulse - latency);
    env.note("MEASURE " + env.test_name + say(": reset %s, pulse at %llu for %lld, A's drain turns in the next slot %d", c.what,
                                              (unsigned long long)r.reset_pulse, (long long)c.pulse, r.second_turns));
    if (int64_t(r.reset_pulse) != c.pulse)
      env.fail(say("reset %s: csr_ten_rst at %llu, not at %lld", c.what, (unsigned long long)r.reset_pulse, (long long)c.pulse));
    if (r.second_turns < 1) env.fail(std::string("after the reset ") + c.what + " A was given no drain turn in the next slot");
    if (r.b_packets != alone.b_packets) env.fail(std::string("B's packets beside A's reset ") + c.what + " differ from B alone");
  }
}

// ISOLATION SCENARIOS WITH DRAIN TURNS
// Each scenario draws an AUTO tenant A (K, PRBs, job spacing), an ADMM
// tenant C (K, PRBs, job spacing) and the prefill of B's MMSE backlog from
// its seed. A and C send at the RATE that the share check allows them, and
// run once beside B and once without it. Their packets
// and entries must match the model in both runs and be the same in both,
// with no abort, every drain within the model's drain bound, and their ring
// peaks within the model's bound with drain turns.
BacklogPlan drain_scenario(uint64_t seed) {
  const mtr::Sizes sz = build_sizes();
  mtr::Rng r(seed * 0x9E3779B97F4A7C15ull + 11);
  BacklogPlan p = backlog_plan();
  p.a_kind = mtr::KIND_AUTO;
  p.a_iter = 3 + r.below(6);
  p.a_prbs = 4 * (1 + r.below(2));
  p.a_budget = p.a_prbs / 4;
  p.a_jobs = 3;
  p.a_spacing = 200 + r.below(1800);
  p.c_prbs = 4 + r.below(9);
  p.c_iter = 1 + r.below(8);
  p.c_jobs = 3;
  p.c_spacing = 200 + r.below(1800);
  p.prefill = 600 + r.below(800);
  p.a_ring = 400;
  p.c_ring = 400;
  mtr::TenantCfg a, c;
  a.admm_budget = p.a_budget;
  mtr::Desc da, dc;
  da.kind = mtr::KIND_AUTO;
  da.nprb = p.a_prbs;
  da.iter = p.a_iter;
  dc.kind = mtr::KIND_ADMM;
  dc.nprb = p.c_prbs;
  dc.iter = p.c_iter;
  // Reservations of a few jobs keep the quanta, and with them the drain bound, small enough that
  // B's backlog outlasts it.
  p.a_rsv = std::max(int(mtr::job_cost(sz, da, a)) + 200, 1200 + r.below(1200));
  p.c_rsv = std::max(int(mtr::job_cost(sz, dc, c)) + 200, 1200 + r.below(1200));
  p.b_rsv = p.sym - p.a_rsv - p.c_rsv - 100;
  p.b_prbs = kFullSize ? 263 : 96;
  const int q_a = mtr::turn_quantum(p.a_rsv), q_b = mtr::turn_quantum(p.b_rsv), q_c = mtr::turn_quantum(p.c_rsv);
  const int b_rate = 256 * q_b / (q_a + q_b + q_c);
  const int most = std::min(p.b_rsv, b_rate * p.sym / 256);
  p.b_jobs_per_symbol = std::min(most / (12 * p.b_prbs), 8);
  // A and C send at their RATE, which the share check allows and which leaves B's ring room
  const int sum_q = q_a + q_b + q_c;
  const int paced_rate = kFullSize ? 24 : 12;
  p.a_rate = std::min(paced_rate, 256 * q_a / (sum_q * mtr::share_factor(sz, q_a)));
  p.c_rate = std::min(paced_rate, 256 * q_c / (sum_q * mtr::share_factor(sz, q_c)));
  p.paced = true;
  // A and C share what B's smallest ring leaves
  const int b_need = mtr::ring_need(sz, b_rate, q_b, q_a + q_b + q_c, 3);
  p.a_ring = p.c_ring = std::min(400, (sz.aing_depth() - b_need) / 2);
  p.prefill = std::min(p.prefill, sz.aing_depth() - p.a_ring - p.c_ring - 128);
  return p;
}

struct ScenarioOut {
  std::vector<std::vector<uint32_t>> packets[kTen];
  int64_t drain_margin = 1 << 30;
  int ring_margin = 1 << 30;
};

ScenarioOut run_drain_scenario(Env& env, const BacklogPlan& p, unsigned mask, uint64_t seed) {
  BacklogBench bb(env, p, mask);
  bring_up(bb);
  const int s1 = (env.slot() + 1) & 0xFF;
  const Phase ph = run_phase(bb, s1, seed);
  ScenarioOut out;
  std::vector<mtr::Desc> descs(kTen);
  for (int t = 0; t < kTen; ++t) {
    if (!((mask >> t) & 1)) continue;
    bb.m.b.check_completions(t, 40000);
    check_clean(bb.m, t);
    for (const LlrPacket& pk : bb.m.b.received_log[t]) out.packets[t].push_back(packet_words(pk));
  }
  for (const Stream& j : ph.jobs) descs[size_t(j.tenant)] = j.job.desc;
  const std::string who = (mask >> kB) & 1 ? "beside B" : "without B";
  for (int t : {kA, kC}) {
    const DrainWaits w = check_drain_waits(env, who, ph.batches, t, bb.quanta, true);
    out.drain_margin = std::min(out.drain_margin, w.margin);
  }
  MixRings rings = rings_of(bb.m.b, mask);
  out.ring_margin = check_drain_ring_peaks(env, bb.m.b, rings, (1u << kA) | (1u << kC), (1u << kA) | (1u << kC), descs, 0, true);
  return out;
}

void test_isolation_drain(Env& env) {
  const int count = env.plusarg("scenarios", 1);
  env.max_failures = 40 * count;
  int64_t drain_margin = 1 << 30;
  int ring_margin = 1 << 30, differing = 0;
  std::string failing;
  for (int n = 0; n < count; ++n) {
    const int fails_before = env.fail_count();
    const uint64_t seed = env.seed + uint64_t(n);
    const BacklogPlan p = drain_scenario(seed);
    env.note(say("scenario seed %llu: A AUTO K = %d on %d PRBs every %d cycles at RATE %d, C ADMM K = %d on %d PRBs every %d "
                 "cycles at RATE %d, B %d jobs of %d PRBs per symbol from a backlog of %d", (unsigned long long)seed, p.a_iter,
                 p.a_prbs, p.a_spacing, p.a_rate, p.c_iter, p.c_prbs, p.c_spacing, p.c_rate, p.b_jobs_per_symbol, p.b_prbs,
                 p.prefill));
    const ScenarioOut beside = run_drain_scenario(env, p, 0x7, seed);
    const ScenarioOut alone = run_drain_scenario(env, p, (1u << kA) | (1u << kC), seed);
    for (int t : {kA, kC}) {
      if (beside.packets[t] != alone.packets[t] || beside.packets[t].empty()) {
        ++differing;
        env.fail(say("seed %llu: tenant %d's packets beside B differ from its run without B", (unsigned long long)seed, t));
      }
    }
    drain_margin = std::min(drain_margin, std::min(beside.drain_margin, alone.drain_margin));
    ring_margin = std::min(ring_margin, std::min(beside.ring_margin, alone.ring_margin));
    if (env.fail_count() != fails_before) failing += " " + std::to_string(seed);
  }
  env.note("MEASURE " + env.test_name + say(": %d scenarios from seed %llu, %d tenants differing from their runs without B, "
                                            "smallest drain margin %lld cycles, smallest ring margin %d entries, failing seeds:",
                                            count, (unsigned long long)env.seed, differing, (long long)drain_margin, ring_margin) +
           (failing.empty() ? std::string(" none") : failing));
}

}  // namespace

const std::vector<TestCase>& drain_tests() {
  static const std::vector<TestCase> tests = {
      {"arb_auto_drain", test_arb_auto_drain},
      {"arb_drain_job_end", test_arb_drain_job_end},
      {"arb_drain_reset", test_arb_drain_reset},
      {"arb_drain_egress", test_arb_drain_egress},
      {"arb_admm_cover", test_arb_admm_cover},
      {"isolation_drain", test_isolation_drain},
  };
  return tests;
}

}  // namespace tb
