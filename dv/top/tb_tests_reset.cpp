#include <algorithm>

#include "tb_plan.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr int kSym = 3000;
constexpr int kHold = 1000000;  // keeps the next strobe away until the test moves it

std::string num(long v) { return std::to_string(v); }

uint32_t cq_count(Env& env, int t) { return env.read(tenant_reg(t, kCqCount)) & 0x1F; }

// Whether the received beats are exactly the given ones, sideband included.
bool same_packet(const std::vector<mtr::Beat>& want, const LlrPacket& got) {
  if (got.beats.size() != want.size()) return false;
  for (size_t k = 0; k < want.size(); ++k) {
    if (got.beats[k].last != want[k].last || got.beats[k].user != want[k].user) return false;
    for (int w = 0; w < want[k].data.width / 32; ++w) {
      if (got.beats[k].data[w] != uint32_t(want[k].data.get(32 * w, 32))) return false;
    }
  }
  return true;
}

void expect_outcome(Multi& m, int t, const Stream& s, const std::vector<mtr::Beat>& beats, int status,
                    const std::string& what) {
  if (!beats.empty()) {
    ExpectedPacket e;
    e.name = s.name + ", " + what;
    e.beats = beats;
    e.layers = s.job.desc.layers;
    e.bits = mtr::mod_bits(s.job.desc.mod);
    e.x = s.job.expected.x;
    m.b.expected[t].push_back(e);
  }
  m.b.expect_completion(t, mtr::completion_entry(s.job.desc.tag, status, mtr::JOB_UL, 0), s.name + ", " + what);
}

// SOFT RESET, THEN THE EGRESS PARTITION GIVEN TO ANOTHER TENANT
// T's consumer gives no credit, so T's two packets wait whole in its egress
// partition when their OK entries are posted. T is soft reset, which keeps
// both, and disabled with every job ended, so it is no longer counted. U is
// then given T's egress range and enabled, and runs one EST and two UL jobs
// of the same sizes before T's consumer grants credits. Either the host page
// refuses the move or the enable, or T's packets leave whole with the model's
// LLRs and U's packets and entries are the model's.
void test_reset_kept_partition(Env& env) {
  constexpr int T = 0;
  constexpr int U = 1;
  constexpr int kNprb = 2;
  const unsigned both = (1u << T) | (1u << U);
  env.sink.buffer_beats[T] = 0;
  Multi m(env);
  m.several_per_symbol = true;
  m.bring_up(both, kSym, [&](int, mtr::TenantCfg& c) {
    c.nprb = 4;
    c.ul_deadline = uint16_t(2 * kSym);
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng(env.seed * 101 + 1);
  const int s1 = (env.slot() + 1) & 0xFF;
  const int s2 = (s1 + 2) & 0xFF;
  EstJob est_t = m.make_est(T, s1, kLay, 0xF, 0, kNprb, rng);
  m.start_est(T, est_t, true);
  m.finish_est({{T, &est_t}}, 100000);

  // T's packets complete without a credit
  std::vector<Stream> kept;
  kept.reserve(2);
  kept.push_back(m.make_ul(T, est_t, s1, kSymsPerSlot - 1, 0, kNprb, mtr::MOD_QAM64, rng));
  kept.push_back(m.make_ul(T, est_t, s1, kSymsPerSlot - 1, 0, kNprb, mtr::MOD_QAM256, rng));
  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  const uint64_t beats_before = env.sink.beats;
  for (Stream& s : kept) {
    m.track(&s);
    m.b.push_ok(T, s.job.desc);
  }
  uint64_t at = env.cycle() + 16;
  for (const Stream& s : kept) at = m.schedule(s, at, 0.5) + 2;
  if (!env.wait_until([&] { return cq_count(env, T) >= 2; }, 20000, "OK entries of T's jobs")) return;
  env.step(100);
  if (env.sink.beats != beats_before || env.dut->llr_m_tvalid) env.fail("a beat of T was presented without a credit");

  // Soft reset with both packets complete
  std::vector<mtr::ResetPacket> packets;
  size_t kept_beats = 0;
  for (const Stream& s : kept) {
    mtr::ResetPacket p;
    p.beats = s.job.expected.beats;
    p.complete = true;
    packets.push_back(p);
    kept_beats += p.beats.size();
  }
  const mtr::ResetOutcome out = mtr::ul_soft_reset(m.b.sz, T, packets);
  for (size_t k = 0; k < kept.size(); ++k) expect_outcome(m, T, kept[k], out.packets[k], out.status[k], "kept");
  env.write(kHostTenRst, 1u << T);
  env.wait_until([&] { return ((env.read(kHostTenRst) >> T) & 1) == 0; }, 100, "end of the soft reset");
  env.note("tenant " + num(T) + " reset with " + num(long(kept_beats)) + " beats of two complete packets in beats " +
           num(m.b.cfg[T].egr_base) + " to " + num(m.b.cfg[T].egr_base + m.b.cfg[T].egr_size - 1));

  // T disabled, U moved onto T's egress range and enabled
  env.write(kHostTenEn, 0);
  mtr::TenantCfg& cu = m.b.cfg[U];
  const mtr::TenantCfg& ct = m.b.cfg[T];
  const ApbResult base = env.apb(true, host_tenant_reg(U, kHostEgrBase), uint32_t(ct.egr_base));
  const ApbResult size = env.apb(true, host_tenant_reg(U, kHostEgrSize), uint32_t(ct.egr_size));
  const bool moved = !base.slverr && !size.slverr;
  if (moved) {
    cu.egr_base = ct.egr_base;
    cu.egr_size = ct.egr_size;
  }
  if (env.read(host_tenant_reg(U, kHostEgrBase)) != uint32_t(cu.egr_base) ||
      env.read(host_tenant_reg(U, kHostEgrSize)) != uint32_t(cu.egr_size)) {
    env.fail("EGR_BASE or EGR_SIZE of tenant " + num(U) + " does not read back as written or kept");
  }
  const mtr::HostVerdict verdict = mtr::host_check(m.b.sz, host_tenants(m.b, 1u << U), kSym);
  const ApbResult enable = env.apb(true, kHostTenEn, 1u << U);
  const bool running = !enable.slverr;
  if (!moved) {
    env.note("the host page refused the write of tenant " + num(U) + "'s egress partition");
  } else if (!running) {
    env.note("the host page refused to enable tenant " + num(U) + " on tenant " + num(T) +
             "'s egress range while its kept packets wait (the model's host check " +
             (verdict.ok ? std::string("accepts it") : "refuses it: " + verdict.why) + ")");
  } else {
    if (!verdict.ok) env.fail("TEN_EN accepted a mix that the model's host check refuses: " + verdict.why);
    env.note("tenant " + num(U) + " enabled on beats " + num(cu.egr_base) + " to " +
             num(cu.egr_base + cu.egr_size - 1) + " with tenant " + num(T) + "'s packets still there");
  }

  // U's jobs, before T's consumer takes anything
  std::vector<Stream> fresh;
  fresh.reserve(2);
  if (running) {
    EstJob est_u = m.make_est(U, s2, kLay, 0xF, 0, kNprb, rng);
    m.start_est(U, est_u, true);
    m.finish_est({{U, &est_u}}, 100000);
    fresh.push_back(m.make_ul(U, est_u, s2, kSymsPerSlot - 1, 0, kNprb, mtr::MOD_QAM64, rng));
    fresh.push_back(m.make_ul(U, est_u, s2, kSymsPerSlot - 1, 0, kNprb, mtr::MOD_QAM256, rng));
    env.advance_to(s2, kSymsPerSlot - 1);
    env.strobe_in(kHold);
    for (Stream& s : fresh) expect_and_push(m, s);
    at = env.cycle() + 16;
    for (const Stream& s : fresh) at = m.schedule(s, at, 0.5) + 2;
    env.wait_until([&] { m.b.check_packets(); return m.b.expected[U].empty(); }, 20000, "tenant U's packets");
    m.b.check_completions(U, 4000);
  }

  // T's consumer drains
  const size_t checked = m.b.packets_checked;
  env.sink.grant(T, 2 * int(kept_beats));
  m.b.drain(20000);
  m.b.check_completions(T, 4000);
  env.note("tenant " + num(T) + ": " + num(long(m.b.received_log[T].size())) + " packets received after the move, " +
           num(long(m.b.packets_checked - checked)) + " packets checked");

  // Where T's beats came from
  for (size_t k = 0; k < m.b.received_log[T].size(); ++k) {
    const LlrPacket& p = m.b.received_log[T][k];
    size_t own = 0;
    size_t of_u = 0;
    for (size_t b = 0; b < p.beats.size(); ++b) {
      auto holds = [&](const std::vector<mtr::Beat>& beats) {
        if (b >= beats.size()) return false;
        for (int w = 0; w < beats[b].data.width / 32; ++w) {
          if (p.beats[b].data[w] != uint32_t(beats[b].data.get(32 * w, 32))) return false;
        }
        return true;
      };
      if (k < kept.size() && holds(kept[k].job.expected.beats)) ++own;
      for (const Stream& s : fresh) {
        if (holds(s.job.expected.beats)) {
          ++of_u;
          break;
        }
      }
    }
    env.note("tenant " + num(T) + " packet " + num(long(k)) + ": " + num(long(p.beats.size())) + " beats, " +
             num(long(own)) + " with its own LLRs, " + num(long(of_u)) + " with the LLRs of tenant " + num(U) +
             "'s packets");
  }
  check_clean(m, T);
  check_clean(m, U);
}

// CLOSE REPORTS OF OTHER TENANTS AT T'S CLOSE
// Four tenants with one MMSE bank each and one UL job each of 24 vectors. A
// short job sends 12 vectors and later a 13th with TLAST, which ends its
// receive with LENGTH, so a term closes its packet. A full job closes with its
// last vector. Two vector closes never share a cycle, because the demapper
// delivers one vector per cycle, but a term close can share one with a
// vector close. T is tenant 3 (+reset_tenant). Every run starts from rst_n
// with the same stimulus. Two phases:
// * T full, its vectors every second cycle after the others' heads, and the
//   other three short, their short TLAST beats in consecutive cycles;
// * T short and the other three full, their vectors interleaved.
// In each phase a run with the short TLAST beats long after the other packets
// (late) and no reset gives the TLAST beats, late runs with the TEN_RST
// pready swept up to T's TLAST beat give the first pready that keeps T's
// packet, the same sweep with the other tenants idle gives it for T alone,
// and then the short TLAST beats are swept so that the term closes
// pass the vector close of the other side, each with the pready from one
// before the first keeping one to kTen - 2 after it. In every run T's entry
// and packet must agree (whole with its own status, or cut and RESET as the
// model cuts it), and the others' packets and entries must be the model's.
// Outcomes other than in the late runs are printed and do not fail: the
// interface specification decides the outcome by the cycle of T's close
// report, which may trail the write of T's last beat behind other tenants'
// reports, so no port cycle fixes it.
constexpr int kClosePrb = 2;
constexpr int kCloseShort = 12;        // vectors of a short job before its short TLAST
constexpr uint64_t kCloseTStart = 96;  // first vector of a full T after the start
constexpr int64_t kCloseLate = 600;    // short TLAST beats of the late runs
constexpr int64_t kCloseBefore = 10;   // earliest pready of the late runs before T's TLAST beat
constexpr int64_t kCloseSweep = 6;     // short TLAST positions on either side of the meeting one

struct CloseCase {
  int tenant = kTen - 1;
  bool t_short = false;  // T's job is the short one
  bool alone = false;    // the other tenants push and send nothing
  int64_t term_at = 0;   // first short TLAST beat after the start
  int64_t reset_at = -1; // TEN_RST pready after the start, -1 for no reset
  int64_t latency = 0;   // TEN_RST pready after the write starts
};

struct CloseRun {
  int64_t tlast = -1;        // T's TLAST beat after the start, -1 when none left
  int64_t latency = -1;      // TEN_RST pready after the write starts (run without a reset)
  int status = -1;           // status of T's entry
  size_t beats = 0;          // T's beats on llr_m
  size_t presented = 0;      // of them up to the reset cycle
  std::vector<int64_t> last; // TLAST beat of every tenant after the start, -1 for none
};

void send_vector(Multi& m, const Stream& s, size_t k, bool last, uint64_t cycle) {
  AntVector v;
  v.tenant = s.tenant;
  v.slot = s.job.desc.slot;
  v.symbol = s.job.desc.sym;
  v.sos = k == 0;
  v.last = last;
  for (int a = 0; a < m.b.sz.ant; ++a) {
    v.ant[a].i = int16_t(s.job.y[k][size_t(a)].re);
    v.ant[a].q = int16_t(s.job.y[k][size_t(a)].im);
  }
  m.env.ant.push_at(v, cycle);
}

// Packet of a short job: only batches whose vectors all came before the short TLAST beat reach it.
mtr::UlResult short_packet(Multi& m, const Stream& s, const EstJob& est) {
  size_t delivered = 0;
  for (const mtr::Batch& b : mtr::job_batch_list(s.job.desc, m.b.cfg[s.tenant])) {
    if (b.first_vec + b.nvec <= kCloseShort) delivered = size_t(b.first_vec + b.nvec);
  }
  std::vector<mtr::CVec> head(s.job.y.begin(), s.job.y.begin() + long(delivered));
  return mtr::ul_job(m.b.sz, s.job.desc, m.b.cfg[s.tenant], est.bank, head, s.tenant, mtr::ST_LENGTH);
}

CloseRun close_run(Env& env, const CloseCase& c) {
  const int T = c.tenant;
  CloseRun r;
  r.last.assign(size_t(kTen), -1);
  Multi m(env);
  m.bring_up(0xF, kSym, [&](int, mtr::TenantCfg& cfg) {
    cfg.nprb = 4;
    cfg.rate = 32;
    cfg.ul_deadline = uint16_t(2 * kSym);
  });
  env.watchdog_cycles = 20 * kSym;

  // Banks and jobs, drawn alike in every run
  mtr::Rng rng(env.seed * 103 + 1);
  const int s1 = (env.slot() + 1) & 0xFF;
  std::vector<EstJob> ests;
  ests.reserve(kTen);
  for (int t = 0; t < kTen; ++t) ests.push_back(m.make_est(t, s1, kLay, 0xF, 0, kClosePrb, rng));
  for (int t = 0; t < kTen; ++t) m.start_est(t, ests[size_t(t)], true);
  m.finish_est({{0, &ests[0]}, {1, &ests[1]}, {2, &ests[2]}, {3, &ests[3]}}, 100000);
  std::vector<Stream> jobs;
  jobs.reserve(kTen);
  for (int t = 0; t < kTen; ++t) {
    jobs.push_back(m.make_ul(t, ests[size_t(t)], s1, kSymsPerSlot - 1, 0, kClosePrb, mtr::MOD_QAM64, rng));
  }
  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(kHold);

  // T's packet is checked against the outcome once its entry is known.
  m.b.scored[T] = false;
  auto is_short = [&](int t) { return (t == T) == c.t_short; };
  auto sends = [&](int t) { return t == T || !c.alone; };
  for (int t = 0; t < kTen; ++t) {
    Stream& s = jobs[size_t(t)];
    if (!sends(t)) continue;
    if (t != T && is_short(t)) {
      m.b.expect_packet(t, s.name + ", short", short_packet(m, s, ests[size_t(t)]), s.job.desc.layers, s.job.desc.mod);
      m.b.expect_completion(t, mtr::completion_entry(s.job.desc.tag, mtr::ST_LENGTH, mtr::JOB_UL, 0),
                            s.name + ", short");
    } else if (t != T) {
      m.expect(s);
    }
    m.b.push_ok(t, s.job.desc);
  }
  for (int t = 0; t < kTen; ++t) {
    if (sends(t)) {
      env.wait_until([&] { return (env.read(tenant_reg(t, kStatus)) >> 11) & 1; }, 2000, "UL job receiving");
    }
  }

  // Vectors: heads interleaved, a full T after them, short TLAST beats in consecutive cycles
  const uint64_t start = env.cycle() + 16;
  int order = 0;
  for (int t = 0; t < kTen; ++t) {
    const Stream& s = jobs[size_t(t)];
    const size_t n = s.job.y.size();
    if (!sends(t)) continue;
    if (is_short(t)) {
      for (size_t k = 0; k < size_t(kCloseShort); ++k) {
        send_vector(m, s, k, false, start + uint64_t(kTen) * k + uint64_t(t));
      }
      send_vector(m, s, size_t(kCloseShort), true, start + uint64_t(c.term_at) + uint64_t(order++));
    } else if (t == T) {
      for (size_t k = 0; k < n; ++k) send_vector(m, s, k, k + 1 == n, start + kCloseTStart + 2 * k);
    } else {
      for (size_t k = 0; k < n; ++k) send_vector(m, s, k, k + 1 == n, start + uint64_t(kTen) * k + uint64_t(t));
    }
  }

  // Soft reset at its planned cycle
  uint64_t reset_cycle = 0;
  if (c.reset_at >= 0) {
    reset_cycle = start + uint64_t(c.reset_at);
    const uint64_t begin = reset_cycle - uint64_t(c.latency);
    if (env.cycle() > begin) {
      env.fail("reset " + num(long(c.reset_at)) + " cycles after the start: the write cannot start in time");
      return r;
    }
    while (env.cycle() < begin) {
      env.step();
      m.b.check_packets();
    }
    const ApbResult w = env.apb(true, kHostTenRst, 1u << T);
    if (w.done_cycle != reset_cycle) {
      env.fail("TEN_RST pready at cycle " + num(long(w.done_cycle)) + ", planned " + num(long(reset_cycle)));
    }
  }
  run_to_end(m, 20000);
  env.wait_until([&] { m.b.check_packets(); return cq_count(env, T) >= 1; }, 4000, "T's completion entry");
  env.step(300);
  m.b.check_packets();
  if (c.reset_at < 0) {
    const uint64_t begin = env.cycle();
    const ApbResult w = env.apb(true, kHostTenRst, 1u << T);
    r.latency = int64_t(w.done_cycle - begin);
    env.wait_until([&] { return ((env.read(kHostTenRst) >> T) & 1) == 0; }, 100, "end of the soft reset");
  }

  // T's entry and packet against the model's outcome for that entry
  const Stream& job = jobs[size_t(T)];
  const int own = c.t_short ? mtr::ST_LENGTH : mtr::ST_OK;
  const uint32_t entry = env.read(tenant_reg(T, kCqHead));
  r.status = int((entry >> 8) & 0xF);
  if (entry != mtr::completion_entry(job.job.desc.tag, r.status, mtr::JOB_UL, 0) ||
      (r.status != own && r.status != mtr::ST_RESET)) {
    env.fail("tenant " + num(T) + " entry " + hex32(entry) + " for tag " + num(job.job.desc.tag) + ", expected status " +
             num(own) + " or RESET");
  }
  if (env.read(tenant_reg(T, kCqHead)) != 0) env.fail("tenant " + num(T) + " has a second entry");
  const std::vector<LlrPacket>& got = m.b.received_log[T];
  for (const LlrPacket& p : got) {
    for (const LlrBeat& b : p.beats) {
      ++r.beats;
      if (c.reset_at >= 0 && b.cycle <= reset_cycle) ++r.presented;
      if (b.last && r.tlast < 0) r.tlast = int64_t(b.cycle - start);
    }
  }
  mtr::ResetPacket packet;
  packet.beats = c.t_short ? short_packet(m, job, ests[size_t(T)]).beats : job.job.expected.beats;
  packet.complete = r.status == own || c.reset_at < 0;
  packet.presented = r.presented;
  const mtr::ResetOutcome out = mtr::ul_soft_reset(m.b.sz, T, {packet});
  const std::vector<mtr::Beat>& want = out.packets[0];
  const bool same = want.empty() ? got.empty() : got.size() == 1 && same_packet(want, got[0]);
  if (!same || out.status[0] != r.status) {
    env.fail("tenant " + num(T) + " entry with status " + num(r.status) + " and " + num(long(got.size())) +
             " packets of " + num(long(r.beats)) + " beats, " + num(long(r.presented)) +
             " presented by the reset, where the model has " + num(long(want.size())) + " beats and status " +
             num(out.status[0]));
  }

  // The other tenants as the model has them
  for (int t = 0; t < kTen; ++t) {
    if (!m.b.received_log[t].empty()) r.last[size_t(t)] = int64_t(m.b.received_log[t].back().last_cycle - start);
    if (t == T) continue;
    m.b.check_completions(t, 4000);
    check_clean(m, t, {mtr::ST_LENGTH});
  }
  check_clean(m, T, {mtr::ST_LENGTH, mtr::ST_RESET});
  env.ant.on_accept = nullptr;
  env.expecting = nullptr;
  return r;
}

std::string list_of(const std::vector<int64_t>& cycles) {
  std::string s;
  for (int64_t c : cycles) s += " " + (c < 0 ? std::string("-") : num(long(c)));
  return s;
}

// One phase of the sweep. Returns the (short TLAST, pready) pairs whose outcome differs from the late runs.
std::string close_phase(Env& env, int T, bool t_short, int* runs, int64_t* kept_from, int64_t* alone) {
  const std::string phase = t_short ? "T short" : "T full";
  CloseCase c;
  c.tenant = T;
  c.t_short = t_short;
  c.term_at = kCloseLate;
  const CloseRun ref = close_run(env, c);
  if (ref.tlast < 0 || ref.latency < 0) {
    env.fail(phase + ": the reference run gave no packet of tenant " + num(T));
    return "";
  }
  env.note(phase + ", reference run: TLAST beats of the tenants at" + list_of(ref.last) +
           " cycles after the start, TEN_RST pready " + num(long(ref.latency)) + " cycles after the write starts");

  // The first pready that keeps T's packet
  c.latency = ref.latency;
  int64_t first_kept = -1;
  for (int64_t at = ref.tlast - kCloseBefore; at <= ref.tlast; ++at) {
    c.reset_at = at;
    const CloseRun run = close_run(env, c);
    if (env.fail_count() > env.max_failures) return "";
    const bool kept = run.status != mtr::ST_RESET;
    if (kept && first_kept < 0) first_kept = at;
    if (!kept && first_kept >= 0) {
      env.fail(phase + ", late runs: discarded at pready " + num(long(at)) + " after kept at " + num(long(first_kept)));
    }
  }
  if (first_kept < 0 || first_kept == ref.tlast - kCloseBefore) {
    env.fail(phase + ", late runs: no change from discarded to kept between pready " + num(long(ref.tlast - kCloseBefore)) +
             " and " + num(long(ref.tlast)));
    return "";
  }
  env.note(phase + ", late runs: kept from pready " + num(long(first_kept)) + ", " + num(long(ref.tlast - first_kept)) +
           " cycles before T's TLAST beat");

  // The same pready with the other tenants idle
  CloseCase idle = c;
  idle.alone = true;
  int64_t first_alone = -1;
  for (int64_t at = ref.tlast - kCloseBefore; at <= ref.tlast; ++at) {
    idle.reset_at = at;
    const CloseRun run = close_run(env, idle);
    if (env.fail_count() > env.max_failures) return "";
    if (run.status != mtr::ST_RESET && first_alone < 0) first_alone = at;
  }
  *alone = first_alone;
  env.note(phase + ", other tenants idle: kept from pready " +
           (first_alone < 0 ? std::string("none of the runs") : num(long(first_alone))));

  // Term closes across the vector close of the other side. With T full they meet T's close; with T
  // short T's term close meets the last full packet's close, and the pready moves with the short beat.
  *kept_from = first_kept;
  int64_t meet = 0;
  int64_t target = 0;
  if (t_short) {
    for (int t = 0; t < kTen; ++t) {
      if (t != T) target = std::max(target, ref.last[size_t(t)]);
    }
    meet = target - (ref.tlast - kCloseLate);
  } else {
    int64_t lag = -1;
    int order = 0;
    for (int t = 0; t < kTen; ++t) {
      if (t == T) continue;
      lag = std::max(lag, ref.last[size_t(t)] - kCloseLate - order++);
    }
    meet = ref.tlast - lag;
  }
  std::string differ;
  for (int64_t term_at = meet - kCloseSweep; term_at <= meet + kCloseSweep; ++term_at) {
    c.term_at = term_at;
    const int64_t shift = t_short ? term_at - kCloseLate : 0;
    std::string line;
    std::string beats;
    for (int64_t at = first_kept - 1; at <= first_kept + kTen - 2; ++at) {
      c.reset_at = at + shift;
      const CloseRun run = close_run(env, c);
      if (env.fail_count() > env.max_failures) return differ;
      ++*runs;
      if (beats.empty()) beats = list_of(run.last);
      const bool kept = run.status != mtr::ST_RESET;
      line += kept ? " K" : " D";
      if (kept != (at >= first_kept)) differ += " (" + num(long(term_at)) + ", " + num(long(c.reset_at)) + ")";
    }
    env.note(phase + ", short TLAST at " + num(long(term_at)) + ", pready " + num(long(first_kept - 1 + shift)) + " to " +
             num(long(first_kept + kTen - 2 + shift)) + ":" + line + ", TLAST beats at" + beats);
  }
  return differ;
}

void test_reset_close_contention(Env& env) {
  const int T = env.plusarg("reset_tenant", kTen - 1);
  if (T < 0 || T >= kTen) env.fatal("+reset_tenant must name a tenant of the build");
  int runs = 0;
  int64_t kept_from[2] = {-1, -1};
  int64_t alone[2] = {-1, -1};
  const std::string full = close_phase(env, T, false, &runs, &kept_from[0], &alone[0]);
  const std::string part = close_phase(env, T, true, &runs, &kept_from[1], &alone[1]);
  env.note("MEASURE reset_close_contention: first keeping pready late / others idle: T full " + num(long(kept_from[0])) +
           " / " + num(long(alone[0])) + ", T short " + num(long(kept_from[1])) + " / " + num(long(alone[1])));
  env.note("MEASURE reset_close_contention: " + num(runs) + " runs with term and vector closes meeting, outcome of tenant " +
           num(T) + " other than in the late runs at (short TLAST, pready): T full" +
           (full.empty() ? std::string(" none") : full) + ", T short" + (part.empty() ? std::string(" none") : part));
}

}  // namespace

const std::vector<TestCase>& reset_tests() {
  static const std::vector<TestCase> tests = {
      {"reset_kept_partition", test_reset_kept_partition},
      {"reset_close_contention", test_reset_close_contention},
  };
  return tests;
}

}  // namespace tb
