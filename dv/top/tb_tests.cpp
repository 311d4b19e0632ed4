#include "tb_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "tb_flow.h"
#include "tb_plan.h"

namespace tb {

namespace {

using mtr::MOD_QAM16;
using mtr::MOD_QAM256;
using mtr::MOD_QAM64;
using mtr::MOD_QPSK;

constexpr int kBun2 = 0;
constexpr int kBun4 = 1;
constexpr int kBun8 = 2;
constexpr int kBun16 = 3;

std::string fmt(const char* f, double a, double b = 0, double c = 0, double d = 0) {
  char buf[256];
  std::snprintf(buf, sizeof(buf), f, a, b, c, d);
  return buf;
}

// REGISTERS AFTER RESET
void test_registers(Env& env) {
  Bench b(env);
  b.reset();
  struct Expect {
    uint32_t addr;
    uint32_t value;
  };
  const Expect host[] = {{kHostId, 0x4D545201},
                         {kHostParams, uint32_t(kAnt | (kLay << 8) | (kTen << 16))},
                         {kHostTenEn, 0},
                         {kHostTenRst, 0},
                         {kHostSymCycles, 11400},
                         {kHostIrqStatus, 0},
                         {kHostIrqEnable, 0},
                         {kHostLockstepCount, 0},
                         {kHostErrLog, 0},
                         {kHostErrCount, 0},
                         {kHostBacklog, 0},
                         {kHostTenStatus, 0}};
  for (const Expect& e : host) {
    uint32_t got = env.read(e.addr);
    if (got != e.value) env.fail("host " + hex32(e.addr) + " reads " + hex32(got) + ", reset " + hex32(e.value));
  }
  for (int t = 0; t < kTen; ++t) {
    for (uint32_t off = 0x40; off <= 0x68; off += 4) {
      uint32_t got = env.read(host_tenant_reg(t, off));
      if (got != 0) env.fail("host tenant register " + hex32(host_tenant_reg(t, off)) + " reads " + hex32(got));
    }
    const Expect page[] = {{kCfgNprb, 273},  {kCfgBundle, 1},       {kCfgKinds, 1},    {kCfgRho, 0},
                           {kCfgFloor, 0},   {kCfgLlrScale, 0x100}, {kCfgUlDeadline, 11400},
                           {kCfgDlLead, 0},  {kCfgAdmmBudget, 0},   {kCfgAutoThr, 0},  {kCommit, 0},
                           {kCqHead, 0},     {kCqCount, 0},         {kStatus, 0},      {kErrLog, 0},
                           {kErrCount, 0},   {kCntAdmit, 0},        {kCntDone, 0},     {kCntRefused, 0},
                           {kCntDrop, 0},    {kCntEstDrop, 0},      {kCntPivot, 0},    {kCntCmemFault, 0},
                           {kIrqStatus, 0},  {kIrqEnable, 0},       {kRank0, 0},       {kRank1, 0}};
    for (const Expect& e : page) {
      uint32_t got = env.read(tenant_reg(t, e.addr));
      if (got != e.value) {
        env.fail("tenant " + std::to_string(t) + " " + hex32(e.addr) + " reads " + hex32(got) + ", reset " +
                 hex32(e.value));
      }
    }
  }

  // Timing of a plain access: pready in the second access cycle.
  ApbResult r = env.apb(false, kHostId);
  if (r.access_cycles != 2) env.fail("read completed after " + std::to_string(r.access_cycles) + " access cycles");

  // Shadow copies read back, unlisted offsets read zero without pslverr.
  env.write(tenant_reg(2, kCfgRho), 0x12345678);
  if (env.read(tenant_reg(2, kCfgRho)) != 0x12345678) env.fail("CFG_RHO shadow does not read back");
  env.write(tenant_reg(2, 0x200), 0xFFFFFFFF);
  if (env.read(tenant_reg(2, 0x200)) != 0) env.fail("unlisted offset reads non-zero");
  env.write(host_tenant_reg(3, kHostRsv), 0x1234);
  if (env.read(host_tenant_reg(3, kHostRsv)) != 0x1234) env.fail("RSV of tenant 3 does not read back");
  env.write(host_tenant_reg(3, kHostRsv), 0);

  // The former BACKLOG_CYCLES offset reads zero and ignores writes.
  if (env.apb(true, kHostBacklog, 256).slverr) env.fail("write of offset 0x028 refused");
  if (env.read(kHostBacklog) != 0) env.fail("offset 0x028 reads " + hex32(env.read(kHostBacklog)) + " after a write");

  // HOST SETTINGS CHECKED AT TEN_EN AND SYM_CYCLES WRITES
  // Every write below is predicted by the model's host page, and the plan says
  // which ones must be refused.
  env.write(kHostIrqEnable, 2);
  std::vector<mtr::HostTenant> view(static_cast<size_t>(kTen));
  int sym_cycles = 11400;
  auto setup = [&](int t, int cmem_base, int cmem_limit, int ring_base, int ring_size, int egr_base, int egr_size, int rsv,
                   int rate = 100) {
    env.write(host_tenant_reg(t, kHostCmemBase), uint32_t(cmem_base));
    env.write(host_tenant_reg(t, kHostCmemLimit), uint32_t(cmem_limit));
    env.write(host_tenant_reg(t, kHostAingBase), uint32_t(ring_base));
    env.write(host_tenant_reg(t, kHostAingSize), uint32_t(ring_size));
    env.write(host_tenant_reg(t, kHostLingBase), uint32_t(ring_base));
    env.write(host_tenant_reg(t, kHostLingSize), uint32_t(ring_size));
    env.write(host_tenant_reg(t, kHostEgrBase), uint32_t(egr_base));
    env.write(host_tenant_reg(t, kHostEgrSize), uint32_t(egr_size));
    env.write(host_tenant_reg(t, kHostRsv), uint32_t(rsv));
    env.write(host_tenant_reg(t, kHostRate), uint32_t(rate));
    mtr::HostTenant& h = view[size_t(t)];
    h.cmem_base = cmem_base;
    h.cmem_limit = cmem_limit;
    h.aing_base = h.ling_base = ring_base;
    h.aing_size = h.ling_size = ring_size;
    h.egr_base = egr_base;
    h.egr_size = egr_size;
    h.rsv = rsv;
    h.rate = rate;
  };
  auto refusal_logged = [&](const std::string& what) {
    if (!(env.read(kHostIrqStatus) & 2)) env.fail(what + ": HOST_IRQ_STATUS bit 1 not set");
    if (!env.dut->irq_host) env.fail(what + ": irq_host low");
    // The tag of a refused TEN_EN write is not specified, only the source.
    std::vector<uint32_t> entries = b.read_host_error_log();
    if (entries.size() != 1 || !(entries[0] >> 31) || ((entries[0] >> 4) & 0xF) != kElConfig) {
      env.fail(what + ": " + std::to_string(entries.size()) + " host error log entries, first " +
               (entries.empty() ? std::string("none") : hex32(entries[0])));
    }
    env.write(kHostIrqStatus, 2);
  };
  // No tenant is live or holds egress beats here, so TEN_STATUS follows TEN_EN.
  auto ten_status = [&](const std::string& what) {
    const uint32_t got = env.read(kHostTenStatus);
    if (got != mtr::ten_status(view)) {
      env.fail(what + ": TEN_STATUS " + hex32(got) + ", expected " + hex32(mtr::ten_status(view)));
    }
  };
  // A TEN_EN write against the model, and against the plan (accept or refuse).
  auto enable = [&](uint32_t mask, bool plan, const std::string& what) {
    std::vector<mtr::HostTenant> after = view;
    for (int t = 0; t < kTen; ++t) after[size_t(t)].enabled = (mask >> t) & 1;
    const mtr::HostVerdict v = mtr::host_check(b.sz, after, sym_cycles);
    if (v.ok != plan) env.fail(what + ": the model " + (v.ok ? "accepts" : "refuses (" + v.why + ")") + " against the plan");
    const uint32_t before = env.read(kHostTenEn);
    ApbResult r = env.apb(true, kHostTenEn, mask);
    if (r.slverr == v.ok) env.fail(what + ": TEN_EN write " + (r.slverr ? "refused" : "accepted") + ", the model " +
                                   (v.ok ? "accepts" : "refuses (" + v.why + ")"));
    if (v.ok) {
      view = after;
      if (env.read(kHostTenEn) != mask) env.fail(what + ": TEN_EN reads " + hex32(env.read(kHostTenEn)));
    } else {
      if (env.read(kHostTenEn) != before) env.fail(what + ": TEN_EN changed by a refused write");
      refusal_logged(what);
    }
    ten_status(what);
    return r;
  };
  const int depth = b.sz.cmem_depth();
  const int half = depth / 2, quarter = depth / 4;
  const int past = kFullSize ? 9000 : depth + 32;
  const int rsv1 = 4900, rsv0 = 6400;
  const int q1 = mtr::turn_quantum(rsv1), q0 = mtr::turn_quantum(rsv0);
  // Tenant 1's ring is the smallest the host page takes beside tenant 0 at RSV 6,400.
  const int ring1 = mtr::ring_need(b.sz, 100, q1, q1 + q0, 2);
  const int ring0 = mtr::ring_need(b.sz, 100, q0, q1 + q0, 2);
  setup(1, 0, half, 0, ring1, 0, 2048, rsv1);
  ApbResult on = enable(2, true, "tenant 1 alone");
  // Seven wait states for the host checks
  if (on.access_cycles != 8) env.fail("enabling TEN_EN write took " + std::to_string(on.access_cycles) + " access cycles");
  setup(0, quarter, half + quarter, 1024, 1024, 2048, 2048, rsv0);
  enable(3, false, "cmem partitions overlap");
  setup(0, half, depth, 1024, ring0 - 1, 2048, 2048, rsv0);
  enable(3, false, "rings of tenant 0 one below the ring check");
  setup(0, half, depth, ring1 - 8, 1024, 2048, 2048, rsv0);
  enable(3, false, "ingress partitions overlap");
  setup(0, half, depth, 1024, 1024, 2048, 1, rsv0);
  enable(3, false, "egress of one beat");
  setup(0, half, depth, 1024, 1024, 2048, 2048, sym_cycles - rsv1 + 1);
  enable(3, false, "reservations above SYM_CYCLES");
  setup(0, half, past, 1024, 1024, 2048, 2048, rsv0);
  enable(3, false, "cmem limit past the memory");
  setup(0, half, depth, 1024, 1024, 2048, 2048, rsv0, 200);
  enable(3, false, "tenant 0 RATE 200 above its share");
  setup(0, half, depth, 1024, 1024, 2048, 2048, rsv0 + 64);
  enable(3, false, "tenant 0's quantum breaks the ring check of tenant 1, enabled earlier");
  setup(0, half, depth, 1024, 1024, 2048, 2048, rsv0);
  enable(3, true, "tenant 0 with valid settings");

  // A SYM_CYCLES below the reservations is refused and changes nothing.
  {
    const std::string what = "SYM_CYCLES below the sum of RSV";
    if (mtr::host_check(b.sz, view, rsv0 + rsv1 - 1).ok) env.fail(what + ": the model accepts against the plan");
    ApbResult r = env.apb(true, kHostSymCycles, uint32_t(rsv0 + rsv1 - 1));
    if (!r.slverr) env.fail(what + ": write accepted");
    if (r.access_cycles != 8) env.fail(what + ": write took " + std::to_string(r.access_cycles) + " access cycles");
    if (env.read(kHostSymCycles) != uint32_t(sym_cycles)) env.fail(what + ": SYM_CYCLES changed");
    if (!(env.read(kHostIrqStatus) & 2)) env.fail(what + ": HOST_IRQ_STATUS bit 1 not set");
    const std::vector<uint32_t> log = b.read_host_error_log();
    if (log.size() != 1 || ((log[0] >> 4) & 0xF) != kElConfig || ((log[0] >> 8) & 0xFF) != 0xFF) {
      env.fail(what + ": " + std::to_string(log.size()) + " host error log entries, first " +
               (log.empty() ? std::string("none") : hex32(log[0])) + ", expected EL_CONFIG with tag 0xFF");
    }
    env.write(kHostIrqStatus, 2);
  }

  // Writes of tenant 1's host registers, refused or taken as the model's lock has it. A refused
  // write keeps the register, a taken one writes back the value it had.
  auto host_write = [&](int t, uint32_t reg, uint32_t value, const std::string& what) {
    const uint32_t addr = host_tenant_reg(t, reg);
    const uint32_t before = env.read(addr);
    const bool locked = mtr::host_reg_locked(view[size_t(t)], host_reg_of(reg));
    const ApbResult r = env.apb(true, addr, value);
    if (r.slverr != locked) {
      env.fail(what + ": write of " + hex32(addr) + " " + (r.slverr ? "refused" : "taken") + ", the model " +
               (locked ? "locks it" : "leaves it open"));
    }
    const uint32_t want = r.slverr ? before : value;
    if (env.read(addr) != want) env.fail(what + ": " + hex32(addr) + " reads " + hex32(env.read(addr)));
    std::vector<uint32_t> entries = b.read_host_error_log();
    const size_t logged = r.slverr ? 1 : 0;
    if (entries.size() != logged ||
        (logged && (((entries[0] >> 4) & 0xF) != kElConfig || ((entries[0] >> 8) & 0xFF) != uint32_t(t)))) {
      env.fail(what + ": " + std::to_string(entries.size()) + " host error log entries, first " +
               (entries.empty() ? std::string("none") : hex32(entries[0])) +
               (logged ? ", expected EL_CONFIG with tag " + std::to_string(t) : ", expected none"));
    }
    env.write(kHostIrqStatus, 2);
  };
  if (!mtr::host_reg_locked(view[1], mtr::HREG_RSV)) env.fail("the model leaves RSV of an enabled tenant open");
  host_write(1, kHostRsv, 100, "RSV of enabled tenant 1");
  host_write(1, kHostEgrBase, 0, "EGR_BASE of enabled tenant 1");
  host_write(1, kHostFbud, 3, "FBUD of enabled tenant 1");
  const ApbResult off = env.apb(true, kHostTenEn, 1);
  if (off.slverr) env.fail("clearing a TEN_EN bit refused");
  if (off.access_cycles != 2) env.fail("clearing TEN_EN write took " + std::to_string(off.access_cycles) + " access cycles");
  if (env.read(kHostTenEn) != 1) env.fail("TEN_EN after clearing tenant 1");
  view[1].enabled = false;
  ten_status("tenant 1 disabled");
  for (uint32_t reg = kHostCmemBase; reg <= kHostRate; reg += 4) {
    host_write(1, reg, env.read(host_tenant_reg(1, reg)), "tenant 1 disabled, idle");
  }

  // TEN_STATUS is read only, so a write leaves it as it was.
  env.apb(true, kHostTenStatus, 0xFFFF);
  ten_status("write of TEN_STATUS");
}

// EST THEN UL AT 1, 4 AND 16 LAYERS, QPSK TO 256-QAM, PARTIAL GROUPS
void test_mmse_layers(Env& env) {
  Flow f(env);
  f.noise_std = 400;
  f.bring_up(32, kBun4);

  EstJob e1 = f.est(1, 0xF, 0, 32, layer_scale(1));
  f.ul_round(e1, {{0, 32, MOD_QPSK, 0}, {3, 9, MOD_QAM16, 1}, {13, 19, MOD_QAM256, 2}});

  EstJob e4 = f.est(4, 0xF, 2, 28, layer_scale(4));
  f.ul_round(e4, {{2, 28, MOD_QAM64, 0}, {5, 13, MOD_QAM256, 1}});

  EstJob e16 = f.est(kLay, 0xF, 0, 32, layer_scale(kLay));
  f.ul_round(e16, {{0, 32, MOD_QPSK, 0}, {1, 6, MOD_QAM16, 1}, {7, 17, MOD_QAM64, 2}, {0, 32, MOD_QAM256, 3}});
  env.note("packets checked " + std::to_string(f.b.packets_checked) + ", LLRs " + std::to_string(f.b.llrs_checked));
}

// FULL AND PARTIAL ANTENNA MASKS
void test_mmse_masks(Env& env) {
  Flow f(env, 2);
  f.noise_std = 400;
  f.bring_up(24, kBun4, [](mtr::TenantCfg& c) { c.llr_scale = 0x0040; });
  env.est.gap_prob = 0.2;
  env.ant.gap_prob = 0.2;

  EstJob e = f.est(kLay, 0x5, 0, 24, layer_scale(kLay));
  f.ul_round(e, {{0, 24, MOD_QAM64, 0}, {6, 11, MOD_QAM16, 1}});

  // One layer on one antenna group.
  e = f.est(1, 0x4, 0, 24, layer_scale(1));
  f.ul_round(e, {{0, 24, MOD_QAM256, 0}, {1, 2, MOD_QPSK, 1}});

  e = f.est(capped_layers(8), 0xB, 4, 20, layer_scale(capped_layers(8)));
  f.ul_round(e, {{4, 20, MOD_QAM16, 0}});
}

// 2-, 4-, 8- AND 16-PRB BUNDLES OVER PARTIAL GROUPS
void test_mmse_bundles(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  f.bring_up(40, kBun2, [](mtr::TenantCfg& c) { c.llr_scale = 0x0020; });

  EstJob e = f.est(4, 0xF, 3, 33, layer_scale(4));
  f.ul_round(e, {{3, 33, MOD_QAM16, 0}, {6, 7, MOD_QAM64, 1}});

  const int codes[] = {kBun4, kBun8, kBun16};
  const int prb0[] = {1, 5, 0};
  const int nprb[] = {38, 30, 40};
  for (int k = 0; k < 3; ++k) {
    f.b.cfg[0].bundle = codes[k];
    f.recommit();
    e = f.est(kLay, 0xF, prb0[k], nprb[k], layer_scale(kLay));
    f.ul_round(e, {{prb0[k], nprb[k], MOD_QAM256, 0}, {prb0[k] + 7, 10, MOD_QPSK, 1}, {prb0[k] + 2, 3, MOD_QAM64, 2}});
  }
}

// FULL-SCALE SAMPLES AT THE 256-QAM CORNER POINTS
void test_mmse_fullscale(Env& env) {
  Flow f(env);
  f.noise_std = 400;
  f.bring_up(8, kBun4, [](mtr::TenantCfg& c) { c.llr_scale = 0x0010; });

  // Group 0 at full-scale estimates, the other one random.
  EstJob e = f.est(kLay, 0xF, 0, 8, layer_scale(kLay), [&](EstJob& j) {
    for (mtr::CInt& c : j.h[0]) {
      c.re = (f.b.data_rng.next() & 1) ? 32767 : -32768;
      c.im = (f.b.data_rng.next() & 1) ? 32767 : -32768;
    }
  });

  // Corner labels of 256-QAM and vectors at the rails.
  std::vector<unsigned> corners;
  double peak = 0;
  for (unsigned label = 0; label < 256; ++label) {
    mtr::CDouble p = mtr::qam_point(MOD_QAM256, label);
    peak = std::max(peak, std::abs(p.real()));
  }
  for (unsigned label = 0; label < 256; ++label) {
    mtr::CDouble p = mtr::qam_point(MOD_QAM256, label);
    if (std::abs(std::abs(p.real()) - peak) < 1e-9 && std::abs(std::abs(p.imag()) - peak) < 1e-9) {
      corners.push_back(label);
    }
  }
  if (corners.size() != 4) env.fail("expected four 256-QAM corner labels, model gives " + std::to_string(corners.size()));

  std::vector<UlJob> jobs = f.make_round(e, {{0, 8, MOD_QAM256, 0}, {0, 8, MOD_QAM256, 1}});
  for (size_t n = 0; n < jobs.size(); ++n) {
    UlJob& j = jobs[n];
    for (size_t v = 0; v < j.y.size(); ++v) {
      int g = int(v / (12 * 4));
      std::vector<mtr::CDouble> s(kLay);
      for (int l = 0; l < kLay; ++l) s[l] = mtr::qam_point(MOD_QAM256, corners[(v + l) % corners.size()]);
      for (int a = 0; a < kAnt; ++a) {
        mtr::CDouble acc = 0;
        for (int l = 0; l < kLay; ++l) {
          const mtr::CInt& c = e.h[g][a * kLay + l];
          acc += mtr::CDouble(double(c.re), double(c.im)) * s[l];
        }
        // First job at the rails, second one scaled to full scale without clipping.
        if (n == 0) {
          j.y[v][a].re = acc.real() >= 0 ? 32767 : -32768;
          j.y[v][a].im = acc.imag() >= 0 ? 32767 : -32768;
        } else {
          double gain = g == 0 ? 32767.0 / (32768.0 * kLay * peak * 1.5) : 1.0;
          j.y[v][a].re = mtr::saturate(std::llround(acc.real() * gain), 16);
          j.y[v][a].im = mtr::saturate(std::llround(acc.imag() * gain), 16);
        }
      }
    }
    j.expected = mtr::ul_job(f.b.sz, j.desc, f.b.cfg[0], e.bank, j.y, 0, mtr::ST_OK);
  }
  f.push_round(jobs);
  f.bind_instant(e);
  f.send_round(jobs);
  f.finish_round();
}

// Gain and error variance of the filter actually built, in double: B = (G + R)^-1
// with R = diag(rho + delta), delta the floor increments of the model's LDL.
std::vector<double> built_filter_sinr(const mtr::Sizes& sz, const mtr::CMat& h, unsigned mask, int layers,
                                      const mtr::TenantCfg& cfg) {
  mtr::GramOut go = mtr::gram(sz, h, mask, layers, cfg.rho, cfg.floor);
  mtr::LdlOut lo = mtr::ldl(sz, go, layers);
  const int n = layers;
  const double rho = double(cfg.rho);
  std::vector<mtr::CDouble> a(n * n), inv(n * n, 0.0);
  std::vector<double> reg(n);
  for (int k = 0; k < n; ++k) reg[k] = rho + double(lo.delta[k]) * std::ldexp(1.0, lo.exp - 22);
  for (int i = 0; i < n; ++i) {
    for (int j = 0; j < n; ++j) {
      mtr::CDouble sum = 0;
      for (int r = 0; r < sz.ant; ++r) {
        if (!((mask >> (r / sz.lane_ant())) & 1)) continue;
        const mtr::CInt& hi = h[r * sz.lay + i];
        const mtr::CInt& hj = h[r * sz.lay + j];
        sum += std::conj(mtr::CDouble(double(hi.re), double(hi.im))) * mtr::CDouble(double(hj.re), double(hj.im));
      }
      a[i * n + j] = sum + (i == j ? reg[i] : 0.0);
    }
    inv[i * n + i] = 1.0;
  }
  for (int c = 0; c < n; ++c) {
    mtr::CDouble p = a[c * n + c];
    for (int j = 0; j < n; ++j) {
      a[c * n + j] /= p;
      inv[c * n + j] /= p;
    }
    for (int r = 0; r < n; ++r) {
      if (r == c) continue;
      mtr::CDouble m = a[r * n + c];
      for (int j = 0; j < n; ++j) {
        a[r * n + j] -= m * a[c * n + j];
        inv[r * n + j] -= m * inv[c * n + j];
      }
    }
  }
  std::vector<double> sinr(n);
  for (int k = 0; k < n; ++k) {
    double mu = 1.0 - reg[k] * inv[k * n + k].real();
    double v = rho * inv[k * n + k].real() - (1.0 - mu) * (1.0 - mu);
    for (int j = 0; j < n; ++j) v += std::norm(inv[k * n + j]) * reg[j] * (reg[j] - rho);
    sinr[k] = mu * mu / v;
  }
  return sinr;
}

// TWO IDENTICAL USERS HIT THE PIVOT FLOOR
void test_pivot_floor(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  const int layers = 4;
  f.bring_up(16, kBun4, [&](mtr::TenantCfg& c) {
    c.llr_scale = 0x0100;
    c.floor = uint32_t(20.0 * f.noise_std * f.noise_std);
  });
  env.write(tenant_reg(0, kIrqEnable), 0x7);

  EstJob e = f.est(layers, 0xF, 0, 16, layer_scale(layers), [&](EstJob& j) {
    for (size_t g = 0; g < j.h.size(); ++g) j.h[g] = f.b.identical_users(j.h[g], 0, 1);
  });
  int groups = int(e.h.size());
  if (e.bank.floored != groups) {
    env.fail("model floors " + std::to_string(e.bank.floored) + " of " + std::to_string(groups) + " groups");
  }
  uint32_t pivots = f.counter(kCntPivot);
  if (pivots != uint32_t(groups)) env.fail("CNT_PIVOT " + std::to_string(pivots) + ", expected " + std::to_string(groups));
  uint32_t irq = f.counter(kIrqStatus);
  if (!(irq & 4)) env.fail("IRQ_STATUS " + hex32(irq) + " without the pivot bit");
  if (!(env.dut->irq_tenant & 1)) env.fail("irq_tenant[0] low with a pivot event enabled");
  std::vector<uint32_t> log = f.b.read_error_log(0);
  int pivot_entries = 0;
  for (uint32_t entry : log) {
    if (((entry >> 4) & 0xF) == kElPivot) {
      int group = (entry >> 8) & 0xFF;
      int info = (entry >> 16) & 0x7FFF;
      int k_first = (info >> 5) & 0xF;
      int n_floor = info & 0x1F;
      if (group != pivot_entries) env.fail("EL_PIVOT entry " + hex32(entry) + " out of group order");
      if (k_first != 1 || n_floor != 1) env.fail("EL_PIVOT entry " + hex32(entry) + ", expected layer 1 floored alone");
      ++pivot_entries;
    }
  }
  if (pivot_entries != groups) env.fail("error log holds " + std::to_string(pivot_entries) + " EL_PIVOT entries");
  env.write(tenant_reg(0, kIrqStatus), 0x7);
  if (env.read(tenant_reg(0, kIrqStatus)) != 0) env.fail("IRQ_STATUS not cleared by W1C");

  // Header SINR mu^2 / v against the SINR of the filter actually built.
  // Identical users stay near 0 dB on both layers whatever the filter.
  for (int g = 0; g < groups; ++g) {
    mtr::Header h = mtr::header_unpack(f.b.sz, e.bank.records[g].words[0]);
    if (!h.floor_hit) env.fail("model header of group " + std::to_string(g) + " without the floor bit");
    std::vector<double> real = built_filter_sinr(f.b.sz, e.h[g], 0xF, layers, f.b.cfg[0]);
    for (int k = 0; k < layers; ++k) {
      double mu = h.mu[k] / 32768.0;
      double v = h.v[k] * std::ldexp(1.0, h.vexp - 16);
      double sinr = v > 0 ? mu * mu / v : 1e30;
      double error_db = 10.0 * std::log10(std::max(sinr, 1e-30) / real[k]);
      env.note(fmt("group %.0f layer %.0f header SINR %.3g, built filter SINR %.3g", g, k, sinr, real[k]));
      if (std::abs(error_db) > 3.0) {
        env.fail(fmt("group %.0f layer %.0f header SINR %.3g against %.3g of the built filter", g, k, sinr, real[k]));
      }
    }
  }

  std::vector<UlJob> jobs = f.make_round(e, {{0, 16, MOD_QPSK, 0}, {0, 16, MOD_QAM16, 1}});
  f.push_round(jobs);
  f.bind_instant(e);
  f.send_round(jobs);
  f.finish_round();

  // LLR magnitudes of the received QPSK packet per layer.
  if (f.b.received_log[0].size() >= 1) {
    const LlrPacket& p = f.b.received_log[0][0];
    std::vector<double> sum(layers, 0.0);
    std::vector<int> count(layers, 0);
    std::vector<std::vector<double>> group_sum(groups, std::vector<double>(layers, 0.0));
    size_t nllr = size_t(jobs[0].y.size()) * layers * 2;
    const size_t beat_bits = size_t(f.b.sz.llr_beat_w());
    for (size_t i = 0; i < nllr; ++i) {
      int v = 0;
      for (int k = 0; k < 6; ++k) {
        size_t pos = i * 6 + k;
        size_t beat = pos / beat_bits;
        if (beat >= p.beats.size()) break;
        v |= int((p.beats[beat].data[(pos % beat_bits) / 32] >> (pos % 32)) & 1) << k;
      }
      if (v >= 32) v -= 64;
      int layer = int((i / 2) % layers);
      sum[layer] += std::abs(v);
      ++count[layer];
      group_sum[i / (2 * layers) / 48][layer] += std::abs(v);
    }
    // At 0 dB a QPSK LLR averages about one at unit scale, like the twin layer.
    for (int g = 0; g < groups; ++g) {
      for (int k = 0; k < layers; ++k) {
        double mean = group_sum[g][k] / 96.0;
        env.note(fmt("group %.0f layer %.0f mean |LLR| %.2f", g, k, mean));
        if (k < 2 && (mean < 0.25 || mean > 2.5)) {
          env.fail(fmt("group %.0f layer %.0f mean |LLR| %.2f, a 0 dB layer gives about 1", g, k, mean));
        }
      }
    }
    for (int k = 0; k < layers; ++k) {
      double mean = count[k] ? sum[k] / count[k] : 0;
      env.note(fmt("layer %.0f mean |LLR| %.2f", k, mean));
      if (k >= 2 && mean < 16.0) env.fail(fmt("layer %.0f mean |LLR| %.2f, too weak for a strong layer", k, mean));
    }
  }
}

// 16 LAYERS AT 256-QAM THEN 64-QAM, ONE VECTOR PER CYCLE
void test_throughput16(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  // A bank of the layout build holds 32 groups.
  const int nprb = kFullSize ? 96 : 48;
  f.bring_up(2 * nprb, kBun4, [](mtr::TenantCfg& c) { c.llr_scale = 0x0040; });
  EstJob e = f.est(kLay, 0xF, 0, 2 * nprb, layer_scale(kLay));
  std::vector<UlJob> jobs = f.make_round(e, {{0, nprb, MOD_QAM256, 0}, {nprb, nprb, MOD_QAM64, 1}});
  f.push_round(jobs);
  f.bind_instant(e);

  std::vector<uint64_t> first(2, 0), last(2, 0);
  int index = 0;
  env.ant.on_accept = [&](const AntVector& v, uint64_t cycle) {
    if (v.sos) first[index] = cycle;
    if (v.last) last[index++] = cycle;
  };
  std::string name_a = "UL tag " + std::to_string(jobs[0].desc.tag);
  std::string name_b = "UL tag " + std::to_string(jobs[1].desc.tag);
  f.b.expect_packet(0, name_a, jobs[0].expected, kLay, jobs[0].desc.mod);
  f.b.expect_completion(0, jobs[0].expected.completion, name_a);
  f.b.expect_packet(0, name_b, jobs[1].expected, kLay, jobs[1].desc.mod);
  f.b.expect_completion(0, jobs[1].expected.completion, name_b);
  f.wait_receiving(20000);
  f.b.send_ul(0, jobs[0]);

  // Completion times from CQ_COUNT, polled back to back. Job B goes out as
  // soon as it is the receiving job.
  std::vector<uint64_t> done(2, 0);
  unsigned have = 0;
  bool b_queued = false;
  uint64_t end = env.cycle() + 60000;
  while (have < 2 && env.cycle() < end && !env.failed()) {
    unsigned count = env.read(tenant_reg(0, kCqCount)) & 0x1F;
    f.b.check_packets();
    while (have < count && have < 2) done[have++] = env.cycle();
    if (!b_queued && env.ant.idle() && index == 1 && env.cycle() > last[0] + 16 && ((f.status() >> 11) & 1)) {
      f.b.send_ul(0, jobs[1]);
      b_queued = true;
    }
  }
  if (have < 2) env.fail("UL jobs did not complete");
  f.finish_round();
  uint64_t gap = first[1] - last[0] - 1;
  env.note(fmt("idle cycles between the two jobs %.0f", double(gap)));
  uint64_t n_vec = jobs[0].y.size() + jobs[1].y.size();
  for (int k = 0; k < 2; ++k) {
    env.note(fmt("job %.0f: %.0f vectors, completion %.0f cycles after its last vector", k, double(jobs[k].y.size()),
                 double(done[k] - last[k])));
  }
  double span = double(done[1] - first[0]);
  env.note(fmt("MEASURE throughput16: %.0f vectors in %.0f cycles from first vector to last completion, %.3f cycles per vector",
               double(n_vec), span, span / double(n_vec + gap)));
  // A stalled array would fall behind by a share of every vector, so the
  // completion would trail the last vector by hundreds of cycles.
  for (int k = 0; k < 2; ++k) {
    if (done[k] - last[k] > 250) {
      env.fail(fmt("job %.0f completed %.0f cycles after its last vector (bound 250), the array fell behind", k,
                   double(done[k] - last[k])));
    }
  }
  if (f.counter(kCntDrop) != 0) env.fail("antenna vectors dropped at one vector per cycle");
}

// 10% RANDOM EGRESS BACKPRESSURE, SMALL EGRESS AND CREDITS
void test_backpressure(Env& env) {
  Flow f(env, 1);
  f.noise_std = 300;
  env.sink.buffer_beats[1] = 24;
  env.sink.return_delay = 40;  // credits limit llr_m to 0.6 beats per cycle
  f.bring_up(48, kBun4, [](mtr::TenantCfg& c) {
    c.llr_scale = 0x0080;
    c.egr_size = 256;
  });
  env.sink.stall_prob = 0.10;
  // A layout-build vector fills twice the share of a beat, so its vectors come
  // at half the rate to stay under the credit limit as at full size.
  env.ant.gap_prob = kFullSize ? 0.3 : 0.65;
  EstJob e = f.est(capped_layers(8), 0xF, 0, 48, layer_scale(capped_layers(8)));
  f.ul_round(e, {{0, 48, MOD_QAM256, 0}, {4, 40, MOD_QAM64, 1}, {0, 48, MOD_QAM16, 2}, {11, 5, MOD_QPSK, 3}});
  env.note(fmt("llr_m beats %.0f, cycles with TVALID and TREADY low %.0f", double(env.sink.beats),
               double(env.sink.valid_not_ready)));
  if (env.sink.valid_not_ready == 0) env.fail("backpressure never met a valid beat");
}

// UL DEADLINE WITH HALF THE VECTORS, TAIL DISCARDED, NEXT JOB CLEAN
void test_ul_abort(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  f.sym_cycles = 4000;
  f.bring_up(16, kBun4, [](mtr::TenantCfg& c) { c.ul_deadline = 1500; });
  EstJob e = f.est(4, 0xF, 0, 16, layer_scale(4));
  std::vector<UlJob> jobs = f.make_round(e, {{0, 16, MOD_QAM64, 0}, {0, 16, MOD_QAM16, 1}});
  f.push_round(jobs);
  f.bind_instant(e);

  // Two whole batches arrive, the rest only after the deadline.
  const size_t sent = 96;
  UlJob head = jobs[0];
  head.y.resize(sent);
  mtr::UlResult cut = mtr::ul_job(f.b.sz, jobs[0].desc, f.b.cfg[0], e.bank, head.y, 0, mtr::ST_DEADLINE);
  std::string name = "UL tag " + std::to_string(jobs[0].desc.tag) + " (deadline)";
  f.b.expect_packet(0, name, cut, 4, MOD_QAM64);
  f.b.expect_completion(0, cut.completion, name);
  f.wait_receiving(20000);
  for (size_t k = 0; k < jobs[0].y.size(); ++k) {
    AntVector v;
    v.tenant = 0;
    v.slot = jobs[0].desc.slot;
    v.symbol = jobs[0].desc.sym;
    v.sos = k == 0;
    v.last = k + 1 == jobs[0].y.size();
    for (int a = 0; a < kAnt; ++a) {
      v.ant[a].i = int16_t(jobs[0].y[k][a].re);
      v.ant[a].q = int16_t(jobs[0].y[k][a].im);
    }
    if (k == sent) {
      env.wait_until([&] { return env.ant.idle(); }, 2000, "first vectors");
      f.b.drain(20000);
      env.note("deadline packet received, tail of the job follows");
    }
    env.ant.push(v);
  }
  env.wait_until([&] { return env.ant.idle(); }, 2000, "tail vectors");

  std::vector<UlJob> rest = {jobs[1]};
  f.send_round(rest);
  f.finish_round();
  std::vector<uint32_t> log = f.b.read_error_log(0);
  uint32_t want = mtr::error_entry(kElJob, mtr::ST_DEADLINE, jobs[0].desc.tag, (mtr::JOB_UL << 4) | 1);
  if (log.size() != 1 || log[0] != want) {
    env.fail("error log after the UL deadline: " + (log.empty() ? std::string("empty") : hex32(log[0])) +
             ", expected " + hex32(want));
  }
  if (f.counter(kCntAbort + 4 * mtr::ST_DEADLINE) != 1) env.fail("CNT_ABORT_2 not one");
  if (f.counter(kCntDrop) != 0) env.fail("tail of the aborted job counted as drops");
}

// TENANT SOFT RESET IN MID-PACKET WITH A BEAT HELD ON LLR_M
void test_soft_reset(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  f.sym_cycles = 4000;
  f.bring_up(16, kBun4);
  EstJob e = f.est(4, 0xF, 0, 16, layer_scale(4));
  std::vector<UlJob> jobs = f.make_round(e, {{0, 16, MOD_QAM64, 0}, {0, 16, MOD_QAM16, 1}});
  f.push_round(jobs);
  f.bind_instant(e);
  f.wait_receiving(20000);
  env.ant.gap_prob = 0.5;
  f.b.send_ul(0, jobs[0]);

  // Hold a beat of the packet under TREADY low, then reset the tenant.
  env.wait_until([&] { return env.sink.beats >= 3; }, 20000, "LLR beats");
  env.sink.stall_prob = 1.0;
  env.wait_until([&] { return env.dut->llr_m_tvalid != 0; }, 2000, "a presented LLR beat");
  env.step(2);
  uint64_t beats_before = env.sink.beats;
  env.ant.flush();
  mtr::Desc late = jobs[1].desc;
  late.tag = f.next_tag++ & 0xFF;
  std::array<uint32_t, 3> words = late.pack();
  env.write(tenant_reg(0, kDesc0), words[0]);
  env.write(tenant_reg(0, kDesc1), words[1]);
  env.write(kHostTenRst, 1);
  uint64_t reset_cycle = env.cycle();
  if (!(env.read(kHostTenRst) & 1)) env.fail("TEN_RST bit 0 reads zero during the soft reset");
  ApbResult push = env.apb(true, tenant_reg(0, kDesc2), words[2]);
  if (!push.slverr) env.fail("push during the soft reset accepted");
  env.step(6);
  env.sink.stall_prob = 0.0;
  env.wait_until([&] { return (env.read(kHostTenRst) & 1) == 0; }, 100, "end of the soft reset");
  if (env.cycle() - reset_cycle > 24) env.fail("soft reset lasted " + std::to_string(env.cycle() - reset_cycle) + " cycles");

  // The held beat completes, then one all-zero beat closes the packet with RESET.
  env.wait_until([&] { return !env.sink.packets[0].empty(); }, 2000, "the closed packet");
  if (!env.sink.packets[0].empty()) {
    LlrPacket p = env.sink.packets[0].front();
    env.sink.packets[0].pop_front();
    const std::vector<mtr::Beat>& full = jobs[0].expected.beats;
    size_t n = p.beats.size();
    env.note("packet closed after " + std::to_string(n) + " beats, " + std::to_string(beats_before) +
             " received before the reset");
    if (n < 2 || n - 1 > full.size()) env.fail("closed packet of " + std::to_string(n) + " beats");
    for (size_t k = 0; k + 1 < n && k < full.size(); ++k) {
      for (int w = 0; w < kBeatWords; ++w) {
        if (p.beats[k].data[w] != uint32_t(full[k].data.get(32 * w, 32))) {
          env.fail("beat " + std::to_string(k) + " before the reset differs from the model");
          break;
        }
      }
      if (p.beats[k].last) env.fail("TLAST on beat " + std::to_string(k) + " before the RESET beat");
    }
    const LlrBeat& term = p.beats.back();
    bool zero = true;
    for (int w = 0; w < kBeatWords; ++w) zero = zero && term.data[w] == 0;
    if (!zero || !term.last || term.user != mtr::ST_RESET) {
      env.fail("terminating beat: TLAST " + std::to_string(term.last) + ", TUSER " + std::to_string(term.user) +
               (zero ? "" : ", data not zero"));
    }
  }

  // Both admitted jobs end with RESET, in order. The refused push logs VE_DISABLED.
  f.b.expect_completion(0, mtr::completion_entry(jobs[0].desc.tag, mtr::ST_RESET, mtr::JOB_UL, 0), "active job");
  f.b.expect_completion(0, mtr::completion_entry(jobs[1].desc.tag, mtr::ST_RESET, mtr::JOB_UL, 0), "queued job");
  f.wait_cq(2, 20000);
  f.b.check_completions(0, 1000);
  std::vector<uint32_t> log = f.b.read_error_log(0);
  uint32_t refused = mtr::error_entry(kElPush, mtr::VE_DISABLED, late.tag, mtr::JOB_UL);
  if (std::find(log.begin(), log.end(), refused) == log.end()) {
    env.fail("error log holds no VE_DISABLED entry " + hex32(refused));
  }
  if (f.counter(kCntAbort + 4 * mtr::ST_RESET) != 2) env.fail("CNT_ABORT_6 not two");
  if (f.counter(kCntDrop) != 0) env.fail("beats of the tenant in soft reset counted as drops");

  // The banks were emptied, so the tenant builds again and runs on its kept credits.
  f.completed_ok = f.counter(kCntDone);
  env.advance_to((env.slot() + 1) & 0xFF, 0);
  env.strobe_in(f.sym_cycles);
  EstJob e2 = f.est(4, 0xF, 0, 16, layer_scale(4));
  f.ul_round(e2, {{0, 16, MOD_QAM64, 0}, {3, 9, MOD_QAM256, 1}});
}

// ONE CARRIER, 16 LAYERS AT 256-QAM, LAST-LLR LATENCY PER SYMBOL
void test_latency(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  // The whole carrier fits a bank of the layout build only on 16-PRB bundles.
  f.bring_up(273, kFullSize ? kBun4 : kBun16, [](mtr::TenantCfg& c) { c.llr_scale = 0x0040; });
  env.sink.stall_prob = 0.10;
  EstJob e = f.est(kLay, 0xF, 0, 273, layer_scale(kLay));
  const int symbols = 3;
  std::vector<UlSpec> specs;
  for (int k = 0; k < symbols; ++k) specs.push_back({0, 273, MOD_QAM256, k});
  std::vector<UlJob> jobs = f.make_round(e, specs);
  f.push_round(jobs);
  f.bind_instant(e);
  env.strobe_in(100);
  env.ant.gap_prob = 0.61;  // 0.39 vectors per cycle, one 100 MHz carrier
  std::vector<uint64_t> first(symbols, 0);
  int index = 0;
  env.ant.on_accept = [&](const AntVector& v, uint64_t cycle) {
    if (v.sos && index < symbols) first[index++] = cycle;
  };
  for (int k = 0; k < symbols; ++k) {
    env.wait_symbol(e.desc.slot, k, 40000);
    f.wait_receiving(20000);
    std::string name = "UL symbol " + std::to_string(k);
    f.b.expect_packet(0, name, jobs[k].expected, kLay, MOD_QAM256);
    f.b.expect_completion(0, jobs[k].expected.completion, name);
    f.b.send_ul(0, jobs[k]);
    env.wait_until([&] { f.b.check_packets(); return env.ant.idle(); }, 40000, "vectors accepted");
  }
  f.finish_round();
  int missed = 0;
  for (int k = 0; k < symbols && k < int(f.b.received_log[0].size()); ++k) {
    uint64_t latency = f.b.received_log[0][k].last_cycle - first[k];
    env.note(fmt("MEASURE latency symbol %.0f: last LLR %.0f cycles after the first subcarrier (target 11400)", k,
                 double(latency)));
    if (latency > 11400) ++missed;
  }
  if (missed) env.fail(std::to_string(missed) + " symbols missed the 11,400-cycle latency target");
}

// FILTER BUILD OF 138 GROUPS, TWO CARRIERS, ESTIMATES BACK TO BACK
// A half of the layout memory holds two banks of 16 groups, so the layout
// build runs two carriers of 64 PRBs.
void test_filter_build(Env& env) {
  Bench b(env);
  env.watchdog_cycles = 60000;
  b.reset();
  b.start_strobes(11400);
  env.set_symbol_cycles(400);
  const int nprb = kFullSize ? 273 : 64;
  const int half = b.sz.cmem_depth() / 2;
  for (int t = 0; t < 2; ++t) {
    b.default_tenant(t, nprb, kBun4);
    mtr::TenantCfg& c = b.cfg[t];
    c.rho = 90000;
    c.rsv = 5700;
    c.cmem_base = half * t;
    c.cmem_limit = half * (t + 1);
    c.aing_base = 1024 * t;
    c.aing_size = 1024;
    c.ling_base = 1024 * t;
    c.ling_size = 1024;
    c.egr_base = 2048 * t;
    c.egr_size = 2048;
    b.setup_host(t);
  }
  b.enable(0x3);
  if (env.read(kHostTenEn) != 0x3) env.fail("TEN_EN " + hex32(env.read(kHostTenEn)) + " after enabling both tenants");
  b.write_config(0);
  b.commit_and_wait(1);
  if (env.read(tenant_reg(0, kCommit)) & 1) env.fail("tenant 0 commit pending");
  env.set_symbol_cycles(11400);
  env.strobe_in(11400);

  std::vector<EstJob> jobs;
  for (int t = 0; t < 2; ++t) {
    mtr::Desc d;
    d.type = mtr::JOB_EST;
    d.tag = 10 + t;
    d.slot = (env.slot() + 1) & 0xFF;
    d.prb0 = 0;
    d.nprb = nprb;
    d.mask = 0xF;
    d.layers = kLay;
    d.kind = mtr::KIND_MMSE;
    EstJob j = b.make_est(t, d, layer_scale(kLay));
    j.bank = mtr::est_job(b.sz, d, b.cfg[t], j.h);
    b.push_ok(t, d);
    jobs.push_back(j);
  }
  for (int t = 0; t < 2; ++t) {
    env.wait_until([&] { return (env.read(tenant_reg(t, kStatus)) >> 10) & 1; }, 20000, "EST job active");
  }
  uint64_t start = env.cycle();
  for (int t = 0; t < 2; ++t) b.send_est(t, jobs[t]);
  env.wait_until([&] { return env.est.idle(); }, 400000, "estimates accepted");
  uint64_t last_row = env.est.last_beat_cycle;
  std::vector<uint64_t> done(2, 0);
  uint64_t end = env.cycle() + 200000;
  while ((!done[0] || !done[1]) && env.cycle() < end && !env.failed()) {
    for (int t = 0; t < 2; ++t) {
      if (!done[t] && (env.read(tenant_reg(t, kCqCount)) & 0x1F) >= 1) done[t] = env.cycle();
    }
  }
  if (!done[0] || !done[1]) env.fail("EST jobs did not complete");
  for (int t = 0; t < 2; ++t) {
    b.expect_completion(t, mtr::completion_entry(jobs[t].desc.tag, mtr::ST_OK, mtr::JOB_EST, jobs[t].bank.floored),
                        "EST tenant " + std::to_string(t));
    b.check_completions(t, 1000);
  }
  uint64_t build = std::max(done[0], done[1]) - last_row;
  env.note(fmt("estimates offered from cycle %.0f, last accepted %.0f cycles later, est_s stalled %.0f cycles",
               double(start), double(last_row - start), double(env.est.stall_cycles)));
  const double groups = double(jobs[0].h.size() + jobs[1].h.size());
  env.note(fmt("MEASURE filter build %.0f groups: %.0f cycles after the last estimate beat (target 64000), %.0f after the first",
               groups, double(build), double(std::max(done[0], done[1]) - start)));
  if (build > 64000) env.fail("filter build took " + std::to_string(build) + " cycles after the last estimate");
}

// RST_N IN MID-TRAFFIC, ACCESSES IN THE FIRST CYCLE AFTER RELEASE
void test_reset_mid(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  f.bring_up(16, kBun4);
  EstJob e = f.est(4, 0xF, 0, 16, layer_scale(4));
  std::vector<UlJob> jobs = f.make_round(e, {{0, 16, MOD_QAM64, 0}});
  f.push_round(jobs);
  f.bind_instant(e);
  f.wait_receiving(20000);
  env.ant.gap_prob = 0.5;
  f.b.send_ul(0, jobs[0]);
  env.sink.stall_prob = 0.5;

  // Reset with LLR beats flowing, one of them held under TREADY low, and
  // vectors still arriving.
  env.wait_until([&] { return env.sink.beats >= 4 && env.ant.pending() > 10; }, 20000, "LLR traffic");
  env.sink.stall_prob = 1.0;
  env.wait_until([&] { return env.sink.valid_not_ready > 0 && env.dut->llr_m_tvalid; }, 2000, "a stalled LLR beat");
  env.note("rst_n low with " + std::to_string(env.ant.pending()) + " vectors pending and " +
           std::to_string(env.sink.beats) + " LLR beats received");
  for (int t = 0; t < kTen; ++t) {
    f.b.expected[t].clear();
    f.b.completions[t].clear();
    env.sink.packets[t].clear();
  }
  env.ant.gap_prob = 0.0;
  env.apb_drv.start(false, tenant_reg(0, kStatus), 0);
  env.step(1);
  env.assert_reset(5);
  env.sink.stall_prob = 0.0;

  // A stream beat and an APB access presented in the first cycle out of reset.
  uint64_t first = env.run_from();
  env.wait_until([&] { return env.cycle() == first; }, 10, "release");
  AntVector v;
  v.tenant = 0;
  v.slot = 3;
  v.symbol = 2;
  v.sos = true;
  v.last = true;
  for (int a = 0; a < kAnt; ++a) v.ant[a].i = int16_t(a);
  uint64_t sent_before = env.ant.sent;
  env.ant.push(v);
  env.apb_drv.start(false, kHostId, 0);
  env.step(1);
  if (env.ant.sent != sent_before + 1) env.fail("antenna beat of the first cycle after reset not accepted");
  if (!env.est.ready_seen) {
    int late = 1;
    while (late < 64) {
      env.step(1);
      if (env.est.ready_seen) break;
      ++late;
    }
    env.fail("est_s_tready low in the first cycle after reset, high " + std::to_string(late) + " cycles later");
  }
  env.wait_until([&] { return env.apb_drv.done(); }, 100, "first APB access");
  ApbResult r = env.apb_drv.result();
  env.apb_drv.abandon();
  ApbResult later = env.apb(false, kHostId);
  if (r.rdata != 0x4D545201 || r.slverr || r.access_cycles != later.access_cycles) {
    env.fail("APB read in the first cycle after reset: " + hex32(r.rdata) + " after " +
             std::to_string(r.access_cycles) + " access cycles, a later read takes " +
             std::to_string(later.access_cycles));
  }

  // Everything back at its reset value, the beat counted as a drop.
  if (env.read(kHostTenEn) != 0) env.fail("TEN_EN not cleared by rst_n");
  if (f.counter(kCqCount) != 0) env.fail("completion queue not empty after rst_n");
  if (f.counter(kStatus) != 0) env.fail("STATUS " + hex32(f.counter(kStatus)) + " after rst_n");
  if (f.counter(kCntAdmit) != 0) env.fail("CNT_ADMIT not cleared by rst_n");
  if (f.counter(kCntDrop) != 1) env.fail("CNT_DROP " + std::to_string(f.counter(kCntDrop)) + ", expected the one beat after reset");
  std::vector<uint32_t> log = f.b.read_error_log(0);
  uint32_t drop = mtr::error_entry(kElDrop, 0, 3, (1 << 5) | (1 << 4) | 2);
  if (log.size() != 1 || log[0] != drop) {
    env.fail("error log after the dropped beat: " + (log.empty() ? std::string("empty") : hex32(log[0])) +
             ", expected " + hex32(drop));
  }

  // The block runs a whole round after the reset.
  f.admitted = 0;
  f.completed_ok = 0;
  f.bring_up(16, kBun4, {}, false);
  EstJob e2 = f.est(4, 0xF, 0, 16, layer_scale(4));
  f.ul_round(e2, {{0, 16, MOD_QAM64, 0}, {2, 9, MOD_QAM256, 1}});
}

// DESCRIPTOR VALIDATION ERRORS
void test_desc_errors(Env& env) {
  Flow f(env);
  mtr::AdmitState model;
  env.on_strobe = [&](int, int symbol, uint64_t) { model.strobe(symbol == 0); };
  f.bring_up(24, kBun4, [&](mtr::TenantCfg& c) {
    c.kinds = (1u << mtr::KIND_MMSE) | (1u << mtr::KIND_ADMM);
    c.cmem_limit = 2 * 4 * f.b.sz.rec_words();  // four records per bank
    c.fbud = 6;
    c.rsv = 200;
  });
  env.strobe_in(11400);
  const int s = env.slot();
  const int t = 0;
  auto base = [&](int type) {
    mtr::Desc d;
    d.type = type;
    d.tag = f.next_tag++ & 0xFF;
    d.slot = (s + 1) & 0xFF;
    d.sym = 5;
    d.prb0 = 0;
    d.nprb = 1;
    d.mask = 0xF;
    d.layers = 4;
    d.kind = mtr::KIND_MMSE;
    d.mod = MOD_QPSK;
    d.iter = 1;
    return d;
  };
  auto model_code = [&](int tenant, const mtr::Desc& d) {
    mtr::TenantCfg c = f.b.cfg[tenant];
    if (tenant != t) c = mtr::TenantCfg(), c.enabled = false;
    return mtr::validate_push(f.b.sz, d, c, f.b.host, model);
  };
  int refused = 0;
  auto expect_refusal = [&](int tenant, const mtr::Desc& d, int intent, const char* what) {
    int code = model_code(tenant, d);
    if (code != intent) {
      env.fail(std::string(what) + ": model refuses with " + std::to_string(code) + ", test aims at " +
               std::to_string(intent));
    }
    uint32_t admit_before = env.read(tenant_reg(tenant, kCntAdmit));
    uint32_t status_before = env.read(tenant_reg(tenant, kStatus));
    ApbResult r = f.b.push(tenant, d);
    if (!r.slverr) env.fail(std::string(what) + ": push accepted");
    std::vector<uint32_t> log = f.b.read_error_log(tenant);
    uint32_t want = mtr::error_entry(kElPush, code, d.tag, d.type & 3);
    if (log.size() != 1 || log[0] != want) {
      env.fail(std::string(what) + ": error log " + (log.empty() ? std::string("empty") : hex32(log[0])) +
               ", expected " + hex32(want));
    }
    if (tenant == t) ++refused;
    uint32_t cnt = env.read(tenant_reg(tenant, kCntRefused));
    if (tenant == t && cnt != uint32_t(refused)) env.fail(std::string(what) + ": CNT_REFUSED " + std::to_string(cnt));
    if (env.read(tenant_reg(tenant, kCntAdmit)) != admit_before) env.fail(std::string(what) + ": CNT_ADMIT moved");
    // Admitted jobs not yet popped (STATUS [9:5]) move only with an admission or a pop.
    if (((env.read(tenant_reg(tenant, kStatus)) >> 5) & 0x1F) != ((status_before >> 5) & 0x1F)) {
      env.fail(std::string(what) + ": admitted job count moved");
    }
  };
  std::vector<int> jids;  // job id of every admitted job, in order
  auto admit = [&](const mtr::Desc& d) {
    int code = model_code(t, d);
    if (code != mtr::VE_NONE) env.fail("model refuses tag " + std::to_string(d.tag) + " with " + std::to_string(code));
    jids.push_back(f.admitted % 16);
    if (f.b.push_ok(t, d)) ++f.admitted;
  };

  // STATELESS CAUSES
  mtr::Desc d = base(mtr::JOB_UL);
  expect_refusal(1, d, mtr::VE_DISABLED, "disabled tenant");
  d = base(3);
  expect_refusal(t, d, mtr::VE_TYPE, "type 3");
  d = base(mtr::JOB_UL);
  d.nprb = 0;
  expect_refusal(t, d, mtr::VE_PRB, "PRB count 0");
  d = base(mtr::JOB_UL);
  d.prb0 = 20;
  d.nprb = 5;
  expect_refusal(t, d, mtr::VE_PRB, "PRB range past the carrier");
  d = base(mtr::JOB_UL);
  d.layers = 0;
  expect_refusal(t, d, mtr::VE_LAYERS, "zero layers");
  d = base(mtr::JOB_EST);
  d.layers = kLay + 1;
  expect_refusal(t, d, mtr::VE_LAYERS, "LAY + 1 layers");
  d = base(mtr::JOB_UL);
  d.mask = 0;
  expect_refusal(t, d, mtr::VE_LAYERS, "zero mask");
  d = base(mtr::JOB_EST);
  d.kind = mtr::KIND_ZF;
  expect_refusal(t, d, mtr::VE_MODE, "EST kind not allowed");
  d = base(mtr::JOB_UL);
  d.kind = mtr::KIND_AUTO;
  expect_refusal(t, d, mtr::VE_MODE, "UL kind not allowed");
  d = base(mtr::JOB_DL);
  d.kind = mtr::KIND_MMSE;
  expect_refusal(t, d, mtr::VE_MODE, "DL with an MMSE kind");
  d = base(mtr::JOB_UL);
  d.kind = mtr::KIND_ADMM;
  d.iter = 0;
  expect_refusal(t, d, mtr::VE_ITER, "ADMM with K = 0");
  d.tag = f.next_tag++ & 0xFF;
  d.iter = 9;
  expect_refusal(t, d, mtr::VE_ITER, "ADMM with K = 9");
  d = base(mtr::JOB_EST);
  d.slot = s;
  expect_refusal(t, d, mtr::VE_WINDOW, "EST for the current slot");
  d = base(mtr::JOB_EST);
  d.slot = (s + 3) & 0xFF;
  expect_refusal(t, d, mtr::VE_WINDOW, "EST three slots ahead");
  d = base(mtr::JOB_UL);
  d.slot = (s + 3) & 0xFF;
  expect_refusal(t, d, mtr::VE_WINDOW, "UL three slots ahead");
  d = base(mtr::JOB_UL);
  d.sym = 14;
  expect_refusal(t, d, mtr::VE_WINDOW, "UL symbol 14");
  d = base(mtr::JOB_EST);
  d.nprb = 24;  // six groups, 150 words against 100
  expect_refusal(t, d, mtr::VE_CMEM, "EST bank larger than half the partition");
  d = base(mtr::JOB_UL);
  d.nprb = 24;  // six batches of 48, cost 288 against 200
  expect_refusal(t, d, mtr::VE_ADMIT, "UL cost above RSV");

  // CHARGES OF ADMITTED JOBS
  mtr::Desc est = base(mtr::JOB_EST);
  est.nprb = 16;
  admit(est);
  d = base(mtr::JOB_EST);
  d.nprb = 12;
  expect_refusal(t, d, mtr::VE_FBUDGET, "EST groups above the slot budget");
  mtr::Desc ul = base(mtr::JOB_UL);
  ul.sym = 4;
  ul.nprb = 12;  // three batches, cost 144
  admit(ul);
  d = base(mtr::JOB_UL);
  d.sym = 4;
  d.nprb = 5;  // cost 48 + 26 on top of 144
  expect_refusal(t, d, mtr::VE_ADMIT, "UL cost above what is left of RSV");

  env.advance_to(s, 3);
  env.strobe_in(11400);
  d = base(mtr::JOB_UL);
  d.slot = s;
  d.sym = 2;
  expect_refusal(t, d, mtr::VE_WINDOW, "UL symbol already past");

  // The EST job gets no estimates and misses its deadline at the last symbol
  // of slot s. The UL job then finds no bank.
  env.advance_to(s, kSymsPerSlot - 1);
  env.strobe_in(11400);
  f.b.expect_completion(t, mtr::completion_entry(est.tag, mtr::ST_DEADLINE, mtr::JOB_EST, 0), "EST without estimates");
  f.b.expect_completion(t, mtr::completion_entry(ul.tag, mtr::ST_NOT_READY, mtr::JOB_UL, 0), "UL without a bank");
  f.wait_cq(2, 20000);
  f.b.check_completions(t, 1000);
  model.unpopped = 0;
  model.queued = 0;
  std::vector<uint32_t> log = f.b.read_error_log(t);
  uint32_t want0 = mtr::error_entry(kElJob, mtr::ST_DEADLINE, est.tag, (mtr::JOB_EST << 4) | jids[0]);
  uint32_t want1 = mtr::error_entry(kElJob, mtr::ST_NOT_READY, ul.tag, (mtr::JOB_UL << 4) | jids[1]);
  if (log.size() != 2 || log[0] != want0 || log[1] != want1) {
    env.fail("EL_JOB entries " + (log.size() > 0 ? hex32(log[0]) : std::string("none")) + " " +
             (log.size() > 1 ? hex32(log[1]) : std::string("none")) + ", expected " + hex32(want0) + " " + hex32(want1));
  }

  // QUEUE FULL: small UL jobs of slot s + 2 wait for its bind instant.
  std::vector<mtr::Desc> waiting;
  for (int k = 0; k < 16; ++k) {
    mtr::Desc q = base(mtr::JOB_UL);
    q.slot = (s + 2) & 0xFF;
    q.sym = 5 + k % 9;
    admit(q);
    waiting.push_back(q);
  }
  uint32_t st = env.read(tenant_reg(t, kStatus));
  if ((st & 0x1F) != 16 || ((st >> 5) & 0x1F) != 16) env.fail("STATUS " + hex32(st) + " with 16 jobs queued");
  d = base(mtr::JOB_UL);
  d.slot = (s + 2) & 0xFF;
  d.sym = 13;
  expect_refusal(t, d, mtr::VE_QFULL, "queue full");

  // NO COMPLETION ROOM: the jobs find no bank at the bind instant of slot s + 2.
  env.advance_to((s + 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(11400);
  env.wait_until([&] { return (env.read(tenant_reg(t, kStatus)) & 0x1F) == 0; }, 20000, "queue drained");
  f.wait_cq(16, 20000);
  // Every NOT_READY entry logs an EL_JOB event, so the log is read first.
  log = f.b.read_error_log(t);
  if (log.size() != 16) env.fail("error log holds " + std::to_string(log.size()) + " EL_JOB entries, expected 16");
  model.queued = 0;
  d = base(mtr::JOB_UL);
  d.slot = (s + 3) & 0xFF;
  d.sym = 0;
  expect_refusal(t, d, mtr::VE_CQ_ROOM, "completion queue without room");

  for (size_t k = 0; k < waiting.size(); ++k) {
    uint32_t entry = env.read(tenant_reg(t, kCqHead));
    uint32_t want = mtr::completion_entry(waiting[k].tag, mtr::ST_NOT_READY, mtr::JOB_UL, 0);
    if (entry != want) env.fail("completion " + hex32(entry) + ", expected " + hex32(want));
    uint32_t log_want = mtr::error_entry(kElJob, mtr::ST_NOT_READY, waiting[k].tag, (mtr::JOB_UL << 4) | jids[2 + k]);
    if (k < log.size() && log[k] != log_want) env.fail("EL_JOB entry " + hex32(log[k]) + ", expected " + hex32(log_want));
    if (k == 0) {
      // One popped entry makes room for one job.
      model.unpopped = 15;
      mtr::Desc late = base(mtr::JOB_UL);
      late.slot = (s + 3) & 0xFF;
      late.sym = 0;
      admit(late);
    }
  }
  if (f.counter(kCntAdmit) != uint32_t(f.admitted)) env.fail("CNT_ADMIT " + std::to_string(f.counter(kCntAdmit)));
  if (f.counter(kCntAbort + 4 * mtr::ST_NOT_READY) != 17) {
    env.fail("CNT_ABORT_7 " + std::to_string(f.counter(kCntAbort + 4 * mtr::ST_NOT_READY)) + ", expected 17");
  }
}

// EST JOB ABORTED MID-STREAM, STALE GROUPS AGAINST THE NEXT JOB
void test_est_abort(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  f.sym_cycles = 4000;
  f.bring_up(16, kBun4);
  const int s = env.slot();

  EstJob old_job = f.est_push(4, 0xF, 0, 16, layer_scale(4));
  EstJob partial = old_job;
  partial.h.resize(2);
  f.b.send_est(0, partial);
  env.wait_until([&] { return env.est.idle(); }, 20000, "first groups accepted");
  env.step(2000);

  // The deadline of the old job is the strobe of the last symbol of slot s.
  env.advance_to(s, kSymsPerSlot - 1);
  env.strobe_in(f.sym_cycles);
  f.b.expect_completion(0, mtr::completion_entry(old_job.desc.tag, mtr::ST_DEADLINE, mtr::JOB_EST, 0), "aborted EST");
  f.wait_cq(1, 20000);
  f.b.check_completions(0, 1000);
  std::vector<uint32_t> log = f.b.read_error_log(0);
  uint32_t want = mtr::error_entry(kElJob, mtr::ST_DEADLINE, old_job.desc.tag, (mtr::JOB_EST << 4) | 0);
  if (log.size() != 1 || log[0] != want) {
    env.fail("error log after the EST deadline: " + (log.empty() ? std::string("empty") : hex32(log[0])) +
             ", expected " + hex32(want));
  }
  uint32_t drops_before = f.counter(kCntEstDrop);

  // New job active, then stale groups 2, 3 and 0 of the old one, then the new groups.
  EstJob new_job = f.est_push(4, 0xF, 0, 16, layer_scale(4));
  for (int g : {2, 3, 0}) {
    for (int a = 0; a < kAnt; ++a) {
      EstRow r;
      r.tenant = 0;
      r.slot = old_job.desc.slot;
      r.group = g;
      r.last = a == kAnt - 1;
      for (int l = 0; l < kLay; ++l) {
        r.lay[l].i = int16_t(old_job.h[g][a * kLay + l].re);
        r.lay[l].q = int16_t(old_job.h[g][a * kLay + l].im);
      }
      env.est.push(r);
    }
  }
  f.b.send_est(0, new_job);
  env.wait_until([&] { return env.est.idle(); }, 40000, "estimates accepted");
  f.est_finish(new_job);
  uint32_t drops = f.counter(kCntEstDrop) - drops_before;
  if (drops != 3) env.fail("CNT_EST_DROP counted " + std::to_string(drops) + " stale groups, expected 3");

  f.ul_round(new_job, {{0, 16, MOD_QAM16, 0}, {5, 11, MOD_QAM256, 1}});
}

// MISALIGNED ANTENNA LANES
void test_lockstep(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  f.sym_cycles = 4000;
  f.bring_up(8, kBun4);
  env.write(kHostIrqEnable, 1);
  EstJob e = f.est(4, 0xF, 0, 8, layer_scale(4));
  std::vector<UlJob> jobs = f.make_round(e, {{0, 8, MOD_QAM16, 0}});
  f.push_round(jobs);
  f.bind_instant(e);

  const int injected = 10;
  f.wait_receiving(20000);
  std::string name = "UL tag " + std::to_string(jobs[0].desc.tag);
  f.b.expect_packet(0, name, jobs[0].expected, 4, MOD_QAM16);
  f.b.expect_completion(0, jobs[0].expected.completion, name);
  std::vector<int> where;
  for (int k = 0; k < injected; ++k) where.push_back(env.randint(0, int(jobs[0].y.size()) - 1));
  std::sort(where.begin(), where.end());
  size_t w = 0;
  for (size_t k = 0; k < jobs[0].y.size(); ++k) {
    AntVector v;
    v.tenant = 0;
    v.slot = jobs[0].desc.slot;
    v.symbol = jobs[0].desc.sym;
    v.sos = k == 0;
    v.last = k + 1 == jobs[0].y.size();
    for (int a = 0; a < kAnt; ++a) {
      v.ant[a].i = int16_t(jobs[0].y[k][a].re);
      v.ant[a].q = int16_t(jobs[0].y[k][a].im);
    }
    while (w < where.size() && where[w] == int(k)) {
      AntVector bad = v;
      int kind = env.randint(0, 3);
      if (kind == 0) {
        bad.lane_mask = unsigned(env.randint(1, 14));
      } else {
        bad.odd_lane = env.randint(0, 3);
        bad.odd_field = kind - 1;
      }
      env.ant.push(bad);
      env.note(fmt("misaligned cycle before vector %.0f: lanes %.0f, odd lane %.0f field %.0f", double(k),
                   double(bad.lane_mask), double(bad.odd_lane), double(bad.odd_field)));
      ++w;
    }
    env.ant.push(v);
  }
  f.finish_round();
  uint32_t count = env.read(kHostLockstepCount);
  if (count != uint32_t(injected)) env.fail("LOCKSTEP_COUNT " + std::to_string(count) + ", expected " + std::to_string(injected));
  if (!(env.read(kHostIrqStatus) & 1)) env.fail("HOST_IRQ_STATUS bit 0 not set");
  if (!env.dut->irq_host) env.fail("irq_host low with the lockstep bit enabled");
  std::vector<uint32_t> log = f.b.read_host_error_log();
  int entries = 0;
  for (uint32_t entry : log) {
    if (((entry >> 4) & 0xF) == kElLockstep && (entry >> 31)) ++entries;
  }
  if (entries != injected) env.fail("host error log holds " + std::to_string(entries) + " EL_LOCKSTEP entries");
  env.write(kHostIrqStatus, 1);
  if (env.dut->irq_host) env.fail("irq_host still high after W1C");
  uint32_t drops = f.counter(kCntDrop);
  if (drops != 0) {
    for (uint32_t entry : f.b.read_error_log(0)) env.note("tenant error log " + hex32(entry));
    env.fail("misaligned cycles gave " + std::to_string(drops) + " tenant drops");
  }

  // Layer vectors have no DL job to match yet, so they are counted and not logged.
  for (int k = 0; k < 3; ++k) {
    LayVector v;
    v.tenant = 0;
    v.slot = env.slot();
    v.symbol = 5;
    v.sos = k == 0;
    v.last = k == 2;
    env.lay.push(v);
  }
  env.wait_until([&] { return env.lay.idle(); }, 100, "layer vectors accepted");
  env.step(8);
  drops = f.counter(kCntDrop);
  if (drops != 3) env.fail("CNT_DROP " + std::to_string(drops) + " after three layer vectors");
  std::vector<uint32_t> tenant_log = f.b.read_error_log(0);
  if (!tenant_log.empty()) env.fail("layer drop logged as " + hex32(tenant_log[0]));
}

// TWO UL SYMBOLS BACK TO BACK, NO IDLE CYCLE BETWEEN THEM
void test_rx_no_gap(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  const int nprb = 16;
  f.bring_up(nprb, kBun4, [](mtr::TenantCfg& c) { c.llr_scale = 0x0080; });
  EstJob e = f.est(capped_layers(8), 0xF, 0, nprb, layer_scale(capped_layers(8)));
  std::vector<UlJob> jobs = f.make_round(e, {{0, nprb, MOD_QAM64, 0}, {0, nprb, MOD_QAM16, 1}});
  f.push_round(jobs);
  f.bind_instant(e);

  // Both jobs are bound before the first vector, the second one waits as the next receive.
  env.wait_until([&] { return ((f.status() >> 12) & 3) == 2 && ((f.status() >> 11) & 1); }, 40000,
                 "two UL jobs active");
  std::vector<uint64_t> first(2, 0), last(2, 0);
  int index = 0;
  env.ant.on_accept = [&](const AntVector& v, uint64_t cycle) {
    if (index > 1) return;
    if (v.sos) first[index] = cycle;
    if (v.last) last[index++] = cycle;
  };
  for (int k = 0; k < 2; ++k) {
    std::string name = "UL symbol " + std::to_string(k);
    f.b.expect_packet(f.t, name, jobs[k].expected, jobs[k].desc.layers, jobs[k].desc.mod);
    f.b.expect_completion(f.t, jobs[k].expected.completion, name);
  }
  env.ant.gap_prob = 0.0;
  f.b.send_ul(f.t, jobs[0]);
  f.b.send_ul(f.t, jobs[1]);
  env.wait_until([&] { f.b.check_packets(); return env.ant.idle(); }, 20000, "antenna vectors accepted");
  f.finish_round();
  if (index != 2) {
    env.fail("TLAST of both symbols not accepted");
  } else if (first[1] != last[0] + 1) {
    env.fail(fmt("first vector of symbol 1 %.0f cycles after the last of symbol 0, expected 1",
                 double(first[1] - last[0])));
  }
  uint32_t drops = f.counter(kCntDrop);
  if (drops != 0) env.fail("CNT_DROP " + std::to_string(drops) + " with the next job already bound");
}

// UL DEADLINE ON TENANT 3 WITH HALF A BATCH LEFT IN THE RING
void test_ul_abort_tenant3(Env& env) {
  Flow f(env, 3);
  const int t = f.t;
  f.noise_std = 300;
  f.sym_cycles = 4000;
  f.bring_up(16, kBun4, [](mtr::TenantCfg& c) { c.ul_deadline = 1500; });
  EstJob e = f.est(4, 0xF, 0, 16, layer_scale(4));
  std::vector<UlJob> jobs = f.make_round(e, {{0, 16, MOD_QAM64, 0}, {0, 16, MOD_QAM16, 1}});
  f.push_round(jobs);
  f.bind_instant(e);

  // Two whole batches are processed. Half of the third is written before the deadline and
  // must be skipped, otherwise the next job of the tenant reads it.
  const size_t sent = 96;
  const size_t written = 120;
  UlJob head = jobs[0];
  head.y.resize(sent);
  mtr::UlResult cut = mtr::ul_job(f.b.sz, jobs[0].desc, f.b.cfg[t], e.bank, head.y, 0, mtr::ST_DEADLINE);
  std::string name = "UL tag " + std::to_string(jobs[0].desc.tag) + " (deadline)";
  f.b.expect_packet(t, name, cut, 4, MOD_QAM64);
  f.b.expect_completion(t, cut.completion, name);
  f.wait_receiving(20000);
  for (size_t k = 0; k < jobs[0].y.size(); ++k) {
    AntVector v;
    v.tenant = t;
    v.slot = jobs[0].desc.slot;
    v.symbol = jobs[0].desc.sym;
    v.sos = k == 0;
    v.last = k + 1 == jobs[0].y.size();
    for (int a = 0; a < kAnt; ++a) {
      v.ant[a].i = int16_t(jobs[0].y[k][a].re);
      v.ant[a].q = int16_t(jobs[0].y[k][a].im);
    }
    if (k == written) {
      env.wait_until([&] { return env.ant.idle(); }, 2000, "first vectors");
      f.b.drain(20000);
    }
    env.ant.push(v);
  }
  env.wait_until([&] { return env.ant.idle(); }, 2000, "tail vectors");

  std::vector<UlJob> rest = {jobs[1]};
  f.send_round(rest);
  f.finish_round();
  std::vector<uint32_t> log = f.b.read_error_log(t);
  uint32_t want = mtr::error_entry(kElJob, mtr::ST_DEADLINE, jobs[0].desc.tag, (mtr::JOB_UL << 4) | 1);
  if (log.size() != 1 || log[0] != want) {
    env.fail("error log after the UL deadline: " + (log.empty() ? std::string("empty") : hex32(log[0])) +
             ", expected " + hex32(want));
  }
  if (f.counter(kCntAbort + 4 * mtr::ST_DEADLINE) != 1) env.fail("CNT_ABORT_2 not one");
  if (f.counter(kCntDrop) != 0) env.fail("tail of the aborted job counted as drops");
}

// SECOND BANK BUILT FOR A LATER SLOT BEFORE THE FIRST BANK IS USED
// The partition is the whole memory, so bank 1 starts half way through it.
void test_bank_shadow(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  f.bring_up(24, kBun4);
  // The two banks differ in their layer count at either size.
  const int first_layers = std::min(4, kLay / 2), second_layers = capped_layers(8);
  EstJob first = f.est(first_layers, 0xF, 0, 24, layer_scale(first_layers));

  // The bind for the first slot must still take the first bank.
  mtr::Desc d = first.desc;
  d.tag = f.next_tag++ & 0xFF;
  d.slot = (first.desc.slot + 1) & 0xFF;
  d.layers = second_layers;
  EstJob second = f.b.make_est(f.t, d, layer_scale(second_layers));
  second.bank = mtr::est_job(f.b.sz, d, f.b.cfg[f.t], second.h);
  if (f.b.push_ok(f.t, d)) ++f.admitted;
  env.wait_until([&] { return (f.status() >> 10) & 1; }, 20000, "second EST job active");
  f.b.send_est(f.t, second);
  env.wait_until([&] { return env.est.idle(); }, 200000, "estimates accepted");
  f.est_finish(second);

  f.ul_round(first, {{0, 24, MOD_QAM64, 0}, {5, 9, MOD_QAM16, 1}});
  f.ul_round(second, {{0, 24, MOD_QAM16, 0}});
}

// LAYER POWERS SPREAD OVER 15 OCTAVES AT HIGH NOISE
// Layer l of H is scaled by 2^(-l/2), so the error variances of the filter step through
// every octave from the strongest layer to the weakest.
void test_variance_range(Env& env) {
  Flow f(env);
  f.noise_std = 2000;
  f.bring_up(16, kBun4);
  auto spread = [&](EstJob& job) {
    for (mtr::CMat& h : job.h) {
      for (int a = 0; a < kAnt; ++a) {
        for (int l = 0; l < kLay; ++l) {
          mtr::CInt& c = h[a * kLay + l];
          double gain = std::pow(2.0, -0.5 * l);
          c.re = int(std::lround(c.re * gain));
          c.im = int(std::lround(c.im * gain));
        }
      }
    }
  };
  EstJob e = f.est(kLay, 0xF, 0, 16, layer_scale(kLay), spread);
  f.ul_round(e, {{0, 16, MOD_QPSK, 0}, {0, 16, MOD_QAM256, 1}});
}

// TWO USERS THAT DIFFER BY A PHASE OF 90 DEGREES
// Layer 1 is j times layer 0 on every antenna, so the Gram entry between them is imaginary
// and as large as the diagonal.
void test_pivot_imag(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  f.bring_up(16, kBun4);
  auto rotate = [&](EstJob& job) {
    for (mtr::CMat& h : job.h) {
      for (int a = 0; a < kAnt; ++a) {
        const mtr::CInt c = h[a * kLay];
        h[a * kLay + 1].re = -c.im;
        h[a * kLay + 1].im = c.re;
      }
    }
  };
  EstJob e = f.est(4, 0xF, 0, 16, layer_scale(4), rotate);
  f.ul_round(e, {{0, 16, MOD_QAM16, 0}});
}

}  // namespace

const std::vector<TestCase>& all_tests() {
  static const std::vector<TestCase> tests = [] {
    std::vector<TestCase> list = {
      {"registers", test_registers},     {"mmse_layers", test_mmse_layers},
      {"mmse_masks", test_mmse_masks},   {"mmse_bundles", test_mmse_bundles},
      {"mmse_fullscale", test_mmse_fullscale}, {"pivot_floor", test_pivot_floor},
      {"throughput16", test_throughput16}, {"backpressure", test_backpressure},
      {"latency", test_latency},         {"filter_build", test_filter_build},
      {"reset_mid", test_reset_mid},     {"desc_errors", test_desc_errors},
      {"est_abort", test_est_abort},     {"lockstep", test_lockstep},
      {"ul_abort", test_ul_abort},       {"soft_reset", test_soft_reset},
      {"rx_no_gap", test_rx_no_gap},
      {"ul_abort_tenant3", test_ul_abort_tenant3}, {"bank_shadow", test_bank_shadow},
      {"variance_range", test_variance_range},
      {"pivot_imag", test_pivot_imag},
    };
    for (const TestCase& t : multi_tests()) list.push_back(t);
    for (const TestCase& t : review_tests()) list.push_back(t);
    for (const TestCase& t : downlink_tests()) list.push_back(t);
    for (const TestCase& t : cov_tests()) list.push_back(t);
    for (const TestCase& t : cfg_tests()) list.push_back(t);
    for (const TestCase& t : sched_tests()) list.push_back(t);
    for (const TestCase& t : arb_tests()) list.push_back(t);
    for (const TestCase& t : drain_tests()) list.push_back(t);
    for (const TestCase& t : ring_tests()) list.push_back(t);
    for (const TestCase& t : cost_tests()) list.push_back(t);
    for (const TestCase& t : end_tests()) list.push_back(t);
    for (const TestCase& t : reset_tests()) list.push_back(t);
    for (const TestCase& t : shadow_tests()) list.push_back(t);
    for (const TestCase& t : interval_tests()) list.push_back(t);
    for (const TestCase& t : interval_mix_tests()) list.push_back(t);
    return list;
  }();
  return tests;
}

const TestCase* find_test(const std::string& name) {
  for (const TestCase& t : all_tests()) {
    if (name == t.name) return &t;
  }
  return nullptr;
}

}  // namespace tb
