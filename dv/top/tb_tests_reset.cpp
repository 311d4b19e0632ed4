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

// EGRESS PARTITIONS HELD BY A TENANT THAT IS NO LONGER ENABLED
constexpr int kKeptSym = 2000;
// A read of TEN_STATUS returns the bits of its setup cycle, and the host page sees the egress two
// cycles late, so a read whose first access cycle comes up to this many cycles after the handshake
// of a tenant's last beat still shows the tenant busy, and a later one does not.
constexpr uint64_t kStatusLag = 2;

void check_status(Env& env, uint32_t want, const std::string& what) {
  const uint32_t got = env.read(kHostTenStatus);
  if (got != want) env.fail(what + ": TEN_STATUS " + hex32(got) + ", expected " + hex32(want));
}

// A host write that must be refused: pslverr, the register unchanged, HOST_IRQ_STATUS bit 1 and one
// EL_CONFIG entry with the given tag.
void expect_refused(Env& env, Bench& b, uint32_t addr, uint32_t value, uint32_t tag, const std::string& what) {
  const uint32_t before = env.read(addr);
  const ApbResult r = env.apb(true, addr, value);
  if (!r.slverr) env.fail(what + ": write of " + hex32(value) + " to " + hex32(addr) + " accepted");
  if (env.read(addr) != before) env.fail(what + ": " + hex32(addr) + " changed by a refused write");
  if (!(env.read(kHostIrqStatus) & 2)) env.fail(what + ": HOST_IRQ_STATUS bit 1 not set");
  const std::vector<uint32_t> log = b.read_host_error_log();
  if (log.size() != 1 || ((log[0] >> 4) & 0xF) != kElConfig || ((log[0] >> 8) & 0xFF) != tag) {
    env.fail(what + ": " + num(long(log.size())) + " host error log entries, first " +
             (log.empty() ? std::string("none") : hex32(log[0])) + ", expected EL_CONFIG with tag " + num(tag));
  }
  env.write(kHostIrqStatus, 2);
}

void expect_accepted(Env& env, Bench& b, uint32_t addr, uint32_t value, const std::string& what) {
  const ApbResult r = env.apb(true, addr, value);
  if (r.slverr) env.fail(what + ": write of " + hex32(value) + " to " + hex32(addr) + " refused");
  if (env.read(addr) != value) env.fail(what + ": " + hex32(addr) + " reads " + hex32(env.read(addr)));
  if (env.read(kHostIrqStatus) & 2) {
    env.fail(what + ": HOST_IRQ_STATUS bit 1 set by an accepted write");
    b.read_host_error_log();
    env.write(kHostIrqStatus, 2);
  }
}

// A write of host register reg of tenant t, refused or taken as the model's lock decides for
// the tenant as h has it. plan is what the case needs (true: taken).
void lock_write(Env& env, Bench& b, const mtr::HostTenant& h, int t, uint32_t reg, uint32_t value, bool plan,
                const std::string& what) {
  const bool open = !mtr::host_reg_locked(h, host_reg_of(reg));
  if (open != plan) env.fail(what + ": the model " + (open ? "takes" : "refuses") + " the write against the plan");
  if (open) {
    expect_accepted(env, b, host_tenant_reg(t, reg), value, what);
  } else {
    expect_refused(env, b, host_tenant_reg(t, reg), value, uint32_t(t), what);
  }
}

// A TEN_EN or SYM_CYCLES write, refused or taken as the model's host check decides. plan is what
// the case needs (true: taken).
void check_write(Env& env, Bench& b, uint32_t addr, uint32_t value, const mtr::HostVerdict& v, bool plan,
                 const std::string& what) {
  const std::string said = v.ok ? std::string("takes it") : "refuses it: " + v.why;
  if (v.ok != plan) env.fail(what + ": the model " + said + ", against the plan");
  if (v.ok) {
    expect_accepted(env, b, addr, value, what + " (the model " + said + ")");
  } else {
    expect_refused(env, b, addr, value, addr == kHostSymCycles ? 0xFF : value, what + " (the model " + said + ")");
  }
}

// Cmem, both rings and the tenant's quarter of each; the egress partition is set by the test.
void quarter(const mtr::Sizes& sz, int t, mtr::TenantCfg& c) {
  const int cmem = sz.cmem_depth() / 4;
  c.cmem_base = cmem * t;
  c.cmem_limit = cmem * (t + 1);
  c.aing_base = 512 * t;
  c.aing_size = 512;
  c.ling_base = 512 * t;
  c.ling_size = 512;
}

// Steps until tenant t's expected packets are in and reads TEN_STATUS all the while, then on
// for a few cycles. Reads up to kStatusLag cycles after t's last beat must return busy, later
// ones idle. Only t may send on llr_m. The read after the last beat starts at once, or one
// cycle later with gone_probe, so that its first access cycle is the last one that shows t
// busy or the first one that does not.
void drain_watching(Multi& m, int t, uint32_t busy, uint32_t idle, uint64_t max_cycles, bool gone_probe,
                    const std::string& what) {
  Env& env = m.env;
  std::vector<std::pair<uint64_t, uint32_t>> reads;
  auto sample = [&] {
    const ApbResult r = env.apb(false, kHostTenStatus);
    reads.push_back({r.done_cycle + 1 - uint64_t(r.access_cycles), r.rdata});
    m.b.check_packets();
  };
  size_t total = 0;
  for (const ExpectedPacket& e : m.b.expected[t]) total += e.beats.size();
  const uint64_t from = env.sink.beats;
  const uint64_t end = env.cycle() + max_cycles;
  auto going = [&] { return !m.b.expected[t].empty() && env.cycle() < end && env.fail_count() <= env.max_failures; };

  // Reads while more than a few beats are left, then single cycles up to the last beat
  while (going() && env.sink.beats - from + 8 < total) sample();
  while (going()) {
    env.step();
    m.b.check_packets();
  }
  if (!m.b.expected[t].empty() || m.b.received_log[t].empty()) {
    for (const ExpectedPacket& e : m.b.expected[t]) env.fail(what + ": packet not received: " + e.name);
    m.b.expected[t].clear();
    return;
  }
  const uint64_t last = m.b.received_log[t].back().last_cycle;
  if (env.cycle() != last + 1) env.fail(what + ": the last beat was seen late");
  if (gone_probe) env.step();
  sample();
  while (env.cycle() < last + 16) sample();

  int bad = 0;
  int64_t cleared = -1;
  for (const auto& r : reads) {
    const uint64_t at = r.first;
    const uint32_t value = r.second;
    const uint32_t want = at <= last + kStatusLag ? busy : idle;
    if (value != want && bad++ < 4) {
      env.fail(what + ": TEN_STATUS " + hex32(value) + " read at cycle " + num(long(at)) + ", " +
               num(long(int64_t(at) - int64_t(last))) + " cycles after the last beat, expected " + hex32(want));
    }
    if (at > last && value == idle && cleared < 0) cleared = int64_t(at - last);
  }
  env.note(what + ": " + num(long(reads.size())) + " TEN_STATUS reads, tenant " + num(t) + " idle from the read " +
           (cleared < 0 ? std::string("never") : num(long(cleared)) + " cycles") + " after its last beat");
}

// SOFT RESET, THEN THE EGRESS PARTITION GIVEN TO ANOTHER TENANT
// A and B have egress ranges of 300 beats at 0 and 2,048, and only A is enabled. A's two UL
// jobs end OK with llr_m_tready low, so both packets wait whole in its egress partition and its
// first beat is held on llr_m. A is soft reset, which keeps both, and disabled. A is then no
// longer counted, but its egress is busy: its EGR_BASE is locked and its RSV is not, B may
// move its egress range onto A's but may not be enabled there. Once llr_m_tready is high A's
// packets leave as the model keeps them, A's busy bit falls, and B is enabled on the range and
// runs one EST and two UL jobs of the same sizes.
void test_reset_kept_partition(Env& env) {
  constexpr int A = 0;
  constexpr int B = 1;
  constexpr int kEstPrb = 4;
  constexpr int kUlPrb = 2;
  Multi m(env);
  m.several_per_symbol = true;
  m.bring_up((1u << A) | (1u << B), kKeptSym, [&](int t, mtr::TenantCfg& c) {
    c.nprb = kEstPrb;
    c.ul_deadline = uint16_t(2 * kKeptSym);
    c.rsv = 900;
    quarter(m.b.sz, t, c);
    c.egr_base = t == A ? 0 : 2048;
    c.egr_size = 300;
  });
  env.watchdog_cycles = 20 * kKeptSym;
  auto status = [&](unsigned enabled, unsigned busy) { return mtr::ten_status(host_view(m.b, enabled, 0, busy)); };
  check_status(env, status((1u << A) | (1u << B), 0), "both enabled");
  env.write(kHostTenEn, 1u << A);
  check_status(env, status(1u << A, 0), "tenant " + num(A) + " enabled alone");
  mtr::Rng rng(env.seed * 101 + 1);

  // A's EST job, and its UL jobs with llr_m_tready low
  const int s1 = (env.slot() + 1) & 0xFF;
  EstJob est_a = m.make_est(A, s1, kLay, 0xF, 0, kEstPrb, rng);
  m.start_est(A, est_a, true);
  m.finish_est({{A, &est_a}}, 100000);
  const auto before = previous_symbol(s1, 0);
  if (env.slot() != before.first) env.fatal("tenant A's EST job ended after slot " + num(before.first));
  std::vector<Stream> kept;
  kept.reserve(2);
  kept.push_back(m.make_ul(A, est_a, s1, 0, 0, kUlPrb, mtr::MOD_QAM256, rng));
  kept.push_back(m.make_ul(A, est_a, s1, 1, 0, kUlPrb, mtr::MOD_QAM64, rng));
  env.sink.stall_prob = 1.0;
  Cues cues;
  for (Stream& s : kept) {
    m.track(&s);
    m.b.expect_completion(A, s.job.expected.completion, s.name);
    m.b.push_ok(A, s.job.desc);
    cues.ul(s, s1, s.job.desc.sym, 16, 0.5);
  }
  cues.arm(m);
  env.advance_to(before.first, before.second);
  if (!env.wait_until([&] { return cq_count(env, A) >= 2; }, 4 * kKeptSym, "entries of A's UL jobs")) return;
  env.on_strobe = nullptr;
  m.b.check_completions(A, 100);
  env.step(100);
  size_t kept_beats = 0;
  for (const Stream& s : kept) kept_beats += s.job.expected.beats.size();
  if (env.sink.beats != 0) env.fail("a beat transferred with llr_m_tready low");
  if (!env.dut->llr_m_tvalid || int(env.dut->llr_m_tdest & 3) != A) {
    env.fail("no beat of tenant " + num(A) + " presented on llr_m");
  } else {
    const mtr::Beat& first = kept[0].job.expected.beats[0];
    for (int w = 0; w < m.b.sz.llr_beat_w() / 32; ++w) {
      if (env.dut->llr_m_tdata[w] != uint32_t(first.data.get(32 * w, 32))) {
        env.fail("the beat held on llr_m is not the first beat of " + kept[0].name);
        break;
      }
    }
  }
  check_status(env, status(1u << A, 1u << A), "tenant " + num(A) + " enabled with both packets in its egress");

  // Soft reset with both packets complete and the first beat presented
  std::vector<mtr::ResetPacket> packets;
  for (size_t k = 0; k < kept.size(); ++k) {
    mtr::ResetPacket p;
    p.beats = kept[k].job.expected.beats;
    p.complete = true;
    p.presented = k == 0 ? 1 : 0;
    packets.push_back(p);
  }
  const mtr::ResetOutcome out = mtr::ul_soft_reset(m.b.sz, A, packets);
  for (size_t k = 0; k < kept.size(); ++k) {
    if (out.status[k] != mtr::ST_OK) env.fail("the model ends " + kept[k].name + " other than OK at the reset");
    ExpectedPacket e;
    e.name = kept[k].name + ", kept";
    e.beats = out.packets[k];
    e.layers = kept[k].job.desc.layers;
    e.bits = mtr::mod_bits(kept[k].job.desc.mod);
    e.x = kept[k].job.expected.x;
    m.b.expected[A].push_back(e);
  }
  env.write(kHostTenRst, 1u << A);
  env.wait_until([&] { return ((env.read(kHostTenRst) >> A) & 1) == 0; }, 100, "end of the soft reset");
  check_status(env, status(1u << A, 1u << A), "tenant " + num(A) + " after its soft reset");
  env.write(kHostTenEn, 0);
  const uint32_t busy_status = status(0, 1u << A);
  check_status(env, busy_status, "tenant " + num(A) + " disabled with its kept packets");
  env.note("tenant " + num(A) + " reset and disabled with " + num(long(kept_beats)) + " beats of two complete packets " +
           "in beats " + num(m.b.cfg[A].egr_base) + " to " + num(m.b.cfg[A].egr_base + m.b.cfg[A].egr_size - 1));

  // A's egress terms stay locked, its other registers do not, and B is not enabled on A's range
  const mtr::TenantCfg& ca = m.b.cfg[A];
  mtr::TenantCfg& cb = m.b.cfg[B];
  const mtr::HostTenant a_busy = host_view(m.b, 0, 0, 1u << A)[A];
  lock_write(env, m.b, a_busy, A, kHostEgrBase, 1024, false, "EGR_BASE of tenant " + num(A) + " while its egress is busy");
  lock_write(env, m.b, a_busy, A, kHostRsv, uint32_t(ca.rsv), true, "RSV of tenant " + num(A) + " while its egress is busy");
  lock_write(env, m.b, host_view(m.b, 0, 0, 0)[B], B, kHostEgrBase, uint32_t(ca.egr_base), true,
             "EGR_BASE of tenant " + num(B) + ", not counted");
  cb.egr_base = ca.egr_base;
  const mtr::HostVerdict busy = mtr::host_check(m.b.sz, host_view(m.b, 1u << B, 0, 1u << A), kKeptSym);
  const mtr::HostVerdict idle = mtr::host_check(m.b.sz, host_view(m.b, 1u << B, 0, 0), kKeptSym);
  if (!idle.ok) env.fail("the model refuses tenant " + num(B) + " on the range with tenant " + num(A) + " idle: " + idle.why);
  check_write(env, m.b, kHostTenEn, 1u << B, busy, false,
              "TEN_EN of tenant " + num(B) + " on tenant " + num(A) + "'s busy egress");
  check_status(env, busy_status, "after the refused enable");

  // A's consumer takes its beats
  const size_t checked = m.b.packets_checked;
  env.sink.stall_prob = 0.0;
  drain_watching(m, A, busy_status, status(0, 0), 20000, false, "tenant " + num(A) + "'s kept packets");
  if (m.b.packets_checked - checked != kept.size()) {
    env.fail(num(long(m.b.packets_checked - checked)) + " of tenant " + num(A) + "'s kept packets checked");
  }
  check_status(env, status(0, 0), "tenant " + num(A) + "'s egress empty");

  // B enabled on the range A left, with one EST and two UL jobs
  if (!idle.ok) return;
  check_write(env, m.b, kHostTenEn, 1u << B, idle, true,
              "TEN_EN of tenant " + num(B) + " on the range that tenant " + num(A) + " left");
  check_status(env, status(1u << B, 0), "tenant " + num(B) + " enabled");
  const int s2 = (env.slot() + 2) & 0xFF;
  EstJob est_b = m.make_est(B, s2, kLay, 0xF, 0, kEstPrb, rng);
  m.start_est(B, est_b, true);
  m.finish_est({{B, &est_b}}, 100000);
  const auto before_b = previous_symbol(s2, 0);
  if (env.slot() == s2) env.fatal("tenant B's EST job ended in slot " + num(s2));
  std::vector<Stream> fresh;
  fresh.reserve(2);
  fresh.push_back(m.make_ul(B, est_b, s2, 0, 0, kUlPrb, mtr::MOD_QAM256, rng));
  fresh.push_back(m.make_ul(B, est_b, s2, 1, 0, kUlPrb, mtr::MOD_QAM64, rng));
  Cues cues_b;
  for (Stream& s : fresh) {
    expect_and_push(m, s);
    cues_b.ul(s, s2, s.job.desc.sym, 16, 0.5);
  }
  cues_b.arm(m);
  env.advance_to(before_b.first, before_b.second);
  run_to_end(m, 4 * kKeptSym);
  env.on_strobe = nullptr;
  m.b.check_completions(B, 4000);
  if (cq_count(env, A) != 0) env.fail("tenant " + num(A) + " has a completion entry after its reset");
  env.note("tenant " + num(B) + ": " + num(long(m.b.received_log[B].size())) + " packets received, " +
           num(long(m.b.packets_checked - checked - kept.size())) + " checked");
  check_clean(m, A);
  check_clean(m, B);
}

// EGRESS BUSY WITHOUT A RESET
// T runs one EST and two UL jobs beside U while T's consumer gives no credit, so both
// packets wait whole in T's egress partition when their entries are written. T is then
// disabled. With every job of T ended it is no longer counted, but its egress is busy. Its
// RSV and CMEM_LIMIT take writes, its EGR_BASE, EGR_SIZE and RATE do not, V's enable on a
// range that overlaps T's egress is refused, and a SYM_CYCLES that holds U's reservation but
// not T's as well is taken. C, on partitions of its own, is enabled with an RSV that fits
// beside U only without T's. Once T's consumer grants credits, T's packets leave as the model
// has them, T's busy bit falls, and the egress writes and V's enable are taken. V then runs a
// job on the range T left.
void test_egress_busy_unlock(Env& env) {
  constexpr int U = 0;
  constexpr int C = 1;
  constexpr int T = 2;
  constexpr int V = 3;
  constexpr int kEstPrb = 4;
  constexpr int kUlPrb = 2;
  const int rsv[kTen] = {600, 1000, 800, 600};
  const int egr_base[kTen] = {0, 3000, 1024, 1400};
  const int egr_size[kTen] = {600, 300, 600, 400};
  const int egr_apart = 2048;  // V's range clear of T's, for the model's reference verdicts
  env.sink.buffer_beats[T] = 0;
  Multi m(env);
  m.several_per_symbol = true;
  auto setup = [&](int t, mtr::TenantCfg& c) {
    c.nprb = kEstPrb;
    c.ul_deadline = uint16_t(2 * kKeptSym);
    c.rsv = uint16_t(rsv[t]);
    c.rate = t == T ? 100 : 20;
    quarter(m.b.sz, t, c);
    c.egr_base = egr_base[t];
    c.egr_size = egr_size[t];
  };
  m.bring_up((1u << T) | (1u << U), kKeptSym, setup);
  env.watchdog_cycles = 20 * kKeptSym;
  auto view = [&](unsigned enabled, unsigned busy) { return host_view(m.b, enabled, 0, busy); };
  auto status = [&](unsigned enabled, unsigned busy) { return mtr::ten_status(view(enabled, busy)); };
  check_status(env, status((1u << T) | (1u << U), 0), "T and U enabled");
  mtr::Rng rng(env.seed * 107 + 3);

  // Host pages of V and C, both disabled
  for (int t : {V, C}) {
    m.b.default_tenant(t, kEstPrb, 1);
    setup(t, m.b.cfg[t]);
    m.b.cfg[t].rho = m.b.cfg[U].rho;
    m.b.cfg[t].llr_scale = m.b.cfg[U].llr_scale;
    m.b.cfg[t].fbud = m.b.cfg[U].fbud;
    m.b.setup_host(t);
    m.b.write_config(t);
  }
  check_status(env, status((1u << T) | (1u << U), 0), "V and C set up, not enabled");

  // T's jobs without a credit
  const int s1 = (env.slot() + 1) & 0xFF;
  EstJob est_t = m.make_est(T, s1, kLay, 0xF, 0, kEstPrb, rng);
  m.start_est(T, est_t, true);
  m.finish_est({{T, &est_t}}, 100000);
  const auto before = previous_symbol(s1, 3);
  if (env.slot() != ((s1 - 1) & 0xFF)) env.fatal("tenant T's EST job ended after slot " + num((s1 - 1) & 0xFF));
  std::vector<Stream> held;
  held.reserve(2);
  held.push_back(m.make_ul(T, est_t, s1, 3, 0, kUlPrb, mtr::MOD_QAM16, rng));
  held.push_back(m.make_ul(T, est_t, s1, 4, 0, kUlPrb, mtr::MOD_QAM64, rng));
  Cues cues;
  for (Stream& s : held) {
    expect_and_push(m, s);
    cues.ul(s, s1, s.job.desc.sym, 16, 0.5);
  }
  cues.arm(m);
  env.advance_to(before.first, before.second);
  if (!env.wait_until([&] { return cq_count(env, T) >= 2; }, 4 * kKeptSym, "entries of T's UL jobs")) return;
  env.on_strobe = nullptr;
  env.step(100);
  m.b.check_completions(T, 100);
  if (env.sink.beats != 0 || env.dut->llr_m_tvalid) env.fail("a beat of T was presented without a credit");
  check_status(env, status((1u << U) | (1u << T), 1u << T), "T enabled with both packets in its egress");

  // T disabled, not counted, its egress busy
  env.write(kHostTenEn, 1u << U);
  const uint32_t busy_status = status(1u << U, 1u << T);
  check_status(env, busy_status, "T disabled with both packets in its egress");
  mtr::TenantCfg& ct = m.b.cfg[T];
  const mtr::HostTenant t_busy = view(1u << U, 1u << T)[T];
  const std::string busy_text = " of T while its egress is busy";
  lock_write(env, m.b, t_busy, T, kHostEgrBase, uint32_t(egr_apart), false, "EGR_BASE" + busy_text);
  lock_write(env, m.b, t_busy, T, kHostEgrSize, 300, false, "EGR_SIZE" + busy_text);
  lock_write(env, m.b, t_busy, T, kHostRate, 50, false, "RATE" + busy_text);
  lock_write(env, m.b, t_busy, T, kHostRsv, 100, true, "RSV" + busy_text);
  lock_write(env, m.b, t_busy, T, kHostRsv, uint32_t(rsv[T]), true, "RSV" + busy_text + ", back");
  lock_write(env, m.b, t_busy, T, kHostCmemLimit, uint32_t(ct.cmem_base + 1), true, "CMEM_LIMIT" + busy_text);
  lock_write(env, m.b, t_busy, T, kHostCmemLimit, uint32_t(ct.cmem_limit), true, "CMEM_LIMIT" + busy_text + ", back");

  // V on a range that overlaps T's egress
  const unsigned uv = (1u << U) | (1u << V);
  mtr::TenantCfg& cv = m.b.cfg[V];
  cv.egr_base = egr_apart;
  const mtr::HostVerdict apart_v = mtr::host_check(m.b.sz, view(uv, 1u << T), kKeptSym);
  cv.egr_base = egr_base[V];
  const mtr::HostVerdict idle_v = mtr::host_check(m.b.sz, view(uv, 0), kKeptSym);
  if (!apart_v.ok || !idle_v.ok) env.fail("the model refuses V apart from T's egress or with T idle");
  check_write(env, m.b, kHostTenEn, uv, mtr::host_check(m.b.sz, view(uv, 1u << T), kKeptSym), false,
              "TEN_EN of V over T's busy egress");

  // A SYM_CYCLES that holds U's reservation but not T's as well
  const int short_sym = rsv[U] + rsv[T] - 1;
  {
    std::vector<mtr::HostTenant> counted = view(1u << U, 0);
    counted[T].live = true;
    if (mtr::host_check(m.b.sz, counted, short_sym).ok) env.fail("the model takes SYM_CYCLES " + num(short_sym) + " with T counted");
  }
  check_write(env, m.b, kHostSymCycles, uint32_t(short_sym), mtr::host_check(m.b.sz, view(1u << U, 1u << T), short_sym),
              true, "SYM_CYCLES " + num(short_sym) + " with T's egress busy");
  check_write(env, m.b, kHostSymCycles, uint32_t(kKeptSym), mtr::host_check(m.b.sz, view(1u << U, 1u << T), kKeptSym),
              true, "SYM_CYCLES back to " + num(kKeptSym));

  // C beside U with an RSV that fits only without T's
  const unsigned uc = (1u << U) | (1u << C);
  {
    std::vector<mtr::HostTenant> counted = view(uc, 0);
    counted[T].live = true;
    if (mtr::host_check(m.b.sz, counted, kKeptSym).ok) env.fail("the model takes C beside U with T counted");
  }
  check_write(env, m.b, kHostTenEn, uc, mtr::host_check(m.b.sz, view(uc, 1u << T), kKeptSym), true,
              "TEN_EN of C, its RSV beside U's and T's busy egress");
  check_status(env, status(uc, 1u << T), "C enabled beside T's busy egress");
  env.write(kHostTenEn, 1u << U);
  check_status(env, busy_status, "C disabled again");

  // T's consumer takes its beats
  size_t beats = 0;
  for (const Stream& s : held) beats += s.job.expected.beats.size();
  const size_t checked = m.b.packets_checked;
  env.sink.grant(T, int(beats));
  drain_watching(m, T, busy_status, status(1u << U, 0), 20000, true, "T's packets");
  if (m.b.packets_checked - checked != held.size()) {
    env.fail(num(long(m.b.packets_checked - checked)) + " of T's packets checked");
  }
  check_status(env, status(1u << U, 0), "T's egress empty");

  // The egress writes and V's enable once T has left
  const mtr::HostTenant t_idle = view(1u << U, 0)[T];
  lock_write(env, m.b, t_idle, T, kHostEgrSize, 300, true, "EGR_SIZE of T after its egress emptied");
  lock_write(env, m.b, t_idle, T, kHostEgrSize, uint32_t(egr_size[T]), true, "EGR_SIZE of T, back");
  lock_write(env, m.b, t_idle, T, kHostEgrBase, uint32_t(egr_base[T]), true, "EGR_BASE of T after its egress emptied");
  lock_write(env, m.b, t_idle, T, kHostRate, uint32_t(ct.rate), true, "RATE of T after its egress emptied");
  if (env.read(tenant_reg(V, kCommit)) & 1) env.fail("V's commit still pending a slot after its write");
  check_write(env, m.b, kHostTenEn, uv, idle_v, true, "TEN_EN of V on the range T left");
  check_status(env, status(uv, 0), "U and V enabled");

  // V's job on the range T left
  const int s2 = (env.slot() + 2) & 0xFF;
  EstJob est_v = m.make_est(V, s2, kLay, 0xF, 0, kEstPrb, rng);
  m.start_est(V, est_v, true);
  m.finish_est({{V, &est_v}}, 100000);
  if (env.slot() == s2) env.fatal("tenant V's EST job ended in slot " + num(s2));
  Stream job_v = m.make_ul(V, est_v, s2, 0, 0, kUlPrb, mtr::MOD_QAM256, rng);
  expect_and_push(m, job_v);
  Cues cues_v;
  cues_v.ul(job_v, s2, 0, 16, 0.5);
  cues_v.arm(m);
  const auto before_v = previous_symbol(s2, 0);
  env.advance_to(before_v.first, before_v.second);
  run_to_end(m, 4 * kKeptSym);
  env.on_strobe = nullptr;
  m.b.check_completions(V, 4000);
  if (cq_count(env, T) != 0) env.fail("T has a completion entry after its jobs");
  check_clean(m, T);
  check_clean(m, U);
  check_clean(m, V);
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
      {"egress_busy_unlock", test_egress_busy_unlock},
      {"reset_close_contention", test_reset_close_contention},
  };
  return tests;
}

}  // namespace tb
