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
// B's credits, a_spacing cycles apart.
constexpr int kA = 0, kB = 1;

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
  int prefill = 1400;     // B's antenna ring level before A's jobs start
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
  std::vector<int> quanta;  // of A and B, also in a run of one of them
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
  std::vector<Stream> jobs;  // A's jobs after B's
  size_t a_first = 0;        // index of A's first job
};

// Reset, host pages and the commit of the tenants of the bench. Both tenants' settings are the
// same whether one or both run, and B declares the most that the share check allows beside A.
void bring_up(BacklogBench& bb) {
  const mtr::Sizes sz = build_sizes();
  const BacklogPlan& p = bb.p;
  const int q_a = mtr::turn_quantum(p.a_rsv), q_b = mtr::turn_quantum(p.b_rsv);
  bb.b_rate = 256 * q_b / (q_a + q_b);
  const int b_vectors = 12 * p.b_prbs * p.b_jobs_per_symbol;
  bb.b_per_cycle = double(b_vectors) / p.sym;
  if (bb.b_per_cycle * 256.0 > bb.b_rate)
    bb.env.fatal(say("B's jobs need %d vectors per symbol, more than its RATE %d allows", b_vectors, bb.b_rate));
  bb.quanta.assign(kTen, 0);
  bb.quanta[kA] = q_a;
  bb.quanta[kB] = q_b;

  bb.m.several_per_symbol = true;
  mtr::Desc est[kTen];
  est[kA].type = est[kB].type = mtr::JOB_EST;
  est[kA].nprb = p.a_prbs;
  est[kA].kind = p.a_kind;
  est[kA].layers = est[kB].layers = kLay;
  est[kB].nprb = p.b_prbs;
  est[kB].kind = mtr::KIND_MMSE;
  const int floor[kTen] = {p.a_ring, sz.aing_depth() - p.a_ring, 0, 0};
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
    } else {
      c.nprb = p.b_prbs;
      c.rsv = uint16_t(p.b_rsv);
      c.rate = bb.b_rate;
      // a small egress partition fills while B's credits are held, so B's ring can fill behind it
      c.egr_size = 128;
    }
    if (t == kB) cmem_partitions(bb.m, 0x3, est);
  }, floor);
  const char* kinds[4] = {"MMSE", "ADMM", "AUTO", "ZF"};
  bb.env.note(say("symbol %d cycles; A: %s K = %d, %d jobs of %d PRBs, RSV %d, RATE %d, rings of %d at %d", p.sym,
                  kinds[p.a_kind & 3], p.a_iter, p.a_jobs, p.a_prbs, p.a_rsv, p.a_rate, bb.m.b.cfg[kA].aing_size,
                  bb.m.b.cfg[kA].aing_base));
  bb.env.note(say("B: MMSE, %d jobs of %d PRBs per symbol (%d vectors, %.3f per cycle), RSV %d, RATE %d, rings of %d at %d",
                  p.b_jobs_per_symbol, p.b_prbs, b_vectors, bb.b_per_cycle, p.b_rsv, bb.b_rate, bb.m.b.cfg[kB].aing_size,
                  bb.m.b.cfg[kB].aing_base));
  bb.env.note(say("host page accepts: TEN_EN 0x%x", bb.env.read(kHostTenEn)));
}

// Jobs of slot s: the EST jobs, B's jobs of b_symbols symbols and A's jobs, pushed once the
// model's admission accepts them; then B's prefill and release and A's jobs after it. each_cycle
// runs in every cycle of the main loop with the release cycle (0 before it).
Phase run_phase(BacklogBench& bb, int s, uint64_t seed, const std::function<void(uint64_t)>& each_cycle = {}) {
  Env& env = bb.env;
  Multi& m = bb.m;
  const BacklogPlan& p = bb.p;
  const bool with_a = (bb.mask >> kA) & 1, with_b = (bb.mask >> kB) & 1;
  Phase out;
  env.watchdog_cycles = 4 * uint64_t(p.sym);
  mtr::Rng rng_a(seed * 977 + 1), rng_b(seed * 977 + 2);
  EstJob ea = m.make_est(kA, s, kLay, 0xF, 0, p.a_prbs, rng_a, p.a_kind);
  EstJob eb = m.make_est(kB, s, kLay, 0xF, 0, p.b_prbs, rng_b, mtr::KIND_MMSE);
  if (with_a) m.start_est(kA, ea, true);
  if (with_b) m.start_est(kB, eb, true);
  std::vector<std::pair<int, EstJob*>> built;
  if (with_a) built.push_back({kA, &ea});
  if (with_b) built.push_back({kB, &eb});
  m.finish_est(built, 400000);
  if (with_a && p.a_kind == mtr::KIND_AUTO) {
    for (bool admm : ea.bank.admm) {
      if (!admm) env.fatal("A's AUTO bank has a group built as MMSE, the test needs ADMM groups only");
    }
  }

  out.jobs.reserve(size_t(p.a_jobs + p.b_symbols * p.b_jobs_per_symbol));
  for (int k = 0; k < p.b_symbols; ++k) {
    for (int n = 0; n < p.b_jobs_per_symbol; ++n)
      out.jobs.push_back(m.make_ul(kB, eb, s, k, 0, p.b_prbs, mtr::MOD_QPSK, rng_b));
  }
  out.a_first = out.jobs.size();
  for (int k = 0; k < p.a_jobs; ++k) out.jobs.push_back(m.make_ul(kA, ea, s, k, 0, p.a_prbs, k % 4, rng_a, p.a_iter));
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

  uint64_t ref = 0;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot == s && symbol == 0 && ref == 0) ref = cycle;
  };
  start_logs(env);
  ring_levels().clear_peaks();
  env.advance_to((s - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(200);
  const uint64_t end = env.cycle() + uint64_t(p.b_symbols + p.a_jobs + 4) * uint64_t(p.sym);
  const int b_ring = m.b.cfg[kB].aing_size;
  while (m.b.packets_pending() && env.cycle() < end && env.fail_count() <= env.max_failures) {
    if (ref != 0 && out.from == 0 && env.cycle() == ref + 16) {
      env.sink.hold_credits[kB] = true;
      feed.set_target(kB, p.prefill, env.cycle());
    }
    // B alone releases at the same level, so that its stimulus is the same in both runs
    if (ref != 0 && out.from == 0 && (ring_levels().level[kB][0] >= p.prefill - 16 || (!with_b && env.cycle() == ref + 2000))) {
      env.sink.hold_credits[kB] = false;
      out.from = env.cycle();
      feed.set_target(kB, b_ring - 64, out.from);
      feed.set_rate(kB, bb.b_per_cycle);
      for (int k = 0; k < p.a_jobs && with_a; ++k) feed.add(&out.jobs[out.a_first + size_t(k)], out.from + 16 + uint64_t(k * p.a_spacing));
      feed.set_target(kA, m.b.cfg[kA].aing_size - 16, out.from);
    }
    if (out.from != 0 && out.busy_for == 0 && ring_levels().level[kB][0] < 2 * mtr::batch_hold(m.b.sz))
      out.busy_for = env.cycle() - out.from;
    if (each_cycle) each_cycle(out.from);
    feed.step();
    env.step();
    m.b.check_packets();
  }
  m.b.drain(4000);
  env.on_strobe = nullptr;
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

// SOFT RESET IN A DRAIN TURN
// A runs AUTO as in arb_auto_drain beside B's backlog. A first run finds the
// choices of A's drain turns. The same stimulus then runs twice more, with a
// soft reset of A (HOST_TEN_RST) whose csr_ten_rst pulse falls in the middle
// of A's first drain turn, and with one that falls on the cycle of that
// turn's choice. After each reset A builds a new bank and runs a new AUTO job
// in the next slot, again beside B's backlog, which must drain through a
// drain turn and match the model. B's packets must be the same in every run
// and in a run of B alone.
struct ResetRun {
  std::vector<std::vector<uint32_t>> b_packets;
  std::vector<uint64_t> turns;        // A's drain turns of the first slot
  std::vector<DrainEvent> drain;      // drain log of the first slot
  uint64_t reset_write = 0;           // cycle the HOST_TEN_RST write started
  uint64_t reset_pulse = 0;           // csr_ten_rst of A
  int second_turns = 0;               // A's drain turns in the second slot
};

ResetRun run_reset(Env& env, unsigned mask, int64_t reset_at) {
  BacklogPlan p = backlog_plan();
  p.a_jobs = 2;
  BacklogBench bb(env, p, mask);
  bring_up(bb);
  ResetRun out;
  const bool with_a = (mask >> kA) & 1;
  const int s1 = (env.slot() + 1) & 0xFF;
  bool reset_done = false;
  const Phase first = run_phase(bb, s1, env.seed, [&](uint64_t) {
    if (reset_at < 0 || reset_done || env.cycle() != uint64_t(reset_at)) return;
    reset_done = true;
    out.reset_write = env.cycle();
    bb.m.b.scored[kA] = false;
    bb.m.b.expected[kA].clear();
    bb.m.b.completions[kA].clear();
    env.write(kHostTenRst, 1u << kA);
  });
  for (const DrainEvent& e : first.drain) {
    if (e.kind == kDrainReset && e.tenant == kA && out.reset_pulse == 0) out.reset_pulse = e.cycle;
  }
  out.turns = drain_turns(kA, first.choices, first.events);
  out.drain = first.drain;
  bb.m.b.check_completions(kB, 40000);
  if (with_a && reset_at < 0) bb.m.b.check_completions(kA, 40000);

  // After a reset A's entries are all RESET and its banks empty, so it starts again with a new bank
  if (reset_at >= 0) {
    if (!reset_done) env.fail("the soft reset of A was not written");
    env.wait_until([&] { return (env.read(kHostTenRst) & 1) == 0; }, 200, "end of the soft reset");
    const int popped = bb.m.pop_all(kA);
    env.note(say("A's soft reset at cycle %llu, %d entries popped", (unsigned long long)out.reset_pulse, popped));
    bb.m.banks[kA].reset();
    bb.m.b.received_log[kA].clear();
    env.sink.packets[kA].clear();
    bb.m.b.scored[kA] = true;
  }
  const Phase second = run_phase(bb, (s1 + 1) & 0xFF, env.seed + 1);
  out.second_turns = int(drain_turns(kA, second.choices, second.events).size());
  for (int t : {kA, kB}) {
    if (!((mask >> t) & 1)) continue;
    bb.m.b.check_completions(t, 40000);
    check_clean(bb.m, t, t == kA && reset_at >= 0 ? std::vector<int>{mtr::ST_RESET} : std::vector<int>{});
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
  env.note(say("A's first drain turn chosen at cycle %llu", (unsigned long long)turn));

  // The write-to-pulse latency, from a write placed well before the turn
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

}  // namespace

const std::vector<TestCase>& drain_tests() {
  static const std::vector<TestCase> tests = {
      {"arb_auto_drain", test_arb_auto_drain},
      {"arb_drain_job_end", test_arb_drain_job_end},
      {"arb_drain_reset", test_arb_drain_reset},
  };
  return tests;
}

}  // namespace tb
