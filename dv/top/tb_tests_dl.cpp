#include <algorithm>
#include <cmath>
#include <cstdio>

#include "tb_plan.h"
#include "tb_tests.h"

namespace tb {

namespace {

std::string fmt(const char* f, double a, double b = 0, double c = 0, double d = 0) {
  char buf[256];
  std::snprintf(buf, sizeof(buf), f, a, b, c, d);
  return buf;
}

// ZF settings and per-antenna gains of a DL tenant. With gains, antennas 3, 17
// and 40 get about 2, 1 + j and -2 and the precoder twice the power, so their
// larger samples clip.
void dl_tenant(mtr::TenantCfg& c, bool gains) {
  c.kinds = 0xF;
  c.zf_sigma2 = 1u << 31;
  c.zf_power = gains ? 1u << 31 : 1u << 29;
  c.dl_lead = 0;
  c.dl_gain.clear();
  if (!gains) return;
  c.dl_gain.assign(size_t(kAnt), 0x00004000u);
  const uint32_t special[3][2] = {{3, 0x00007FFFu}, {17, 0x40004000u}, {40, 0x00008000u}};
  for (const auto& s : special) {
    if (int(s[0]) < kAnt) c.dl_gain[s[0]] = s[1];
  }
}

// UL AND DL CHARGED TO ONE INTERVAL
// Every push is predicted by the model's admission rule, and the plan below
// says which ones must be refused. UL of symbol 13 and DL of symbol 0 of the
// next slot share an interval, and with a lead of a whole symbol a DL job is
// charged two intervals back.
void test_charge_ul_dl(Env& env) {
  Multi m(env);
  const int sym = 11400;
  m.bring_up(0x1, sym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0x9;
    c.rsv = 2000;
  });
  mtr::AdmitState st;
  st.slot = env.slot();
  st.sym = env.symbol();
  env.on_strobe = [&](int, int symbol, uint64_t) { st.strobe(symbol == 0); };
  const int c0 = env.slot();
  struct Case {
    int type;
    int slot;
    int symbol;
    int nprb;
    bool admit;
  };
  std::vector<uint32_t> refused_log;
  int tag = 0x20;
  auto run_cases = [&](const std::vector<Case>& cases) {
    for (const Case& k : cases) {
      mtr::Desc d;
      d.type = k.type;
      d.tag = tag++;
      d.slot = k.slot & 0xFF;
      d.sym = k.symbol;
      d.prb0 = 0;
      d.nprb = k.nprb;
      d.mask = 0xF;
      d.layers = kLay;
      d.kind = k.type == mtr::JOB_DL ? mtr::KIND_ZF : mtr::KIND_MMSE;
      const uint32_t cost = mtr::job_cost(m.b.sz, d, m.b.cfg[0]);
      const int want = mtr::validate_push(m.b.sz, d, m.b.cfg[0], m.b.host, st);
      const std::string what = std::string(k.type == mtr::JOB_DL ? "DL" : "UL") + " slot " + std::to_string(d.slot) +
                               " symbol " + std::to_string(d.sym) + " cost " + std::to_string(cost);
      if ((want == mtr::VE_NONE) != k.admit) env.fail(what + ": the model gives code " + std::to_string(want) + " against the plan");
      ApbResult r = m.b.push(0, d);
      env.note(what + (r.slverr ? ": refused" : ": admitted"));
      if (r.slverr != (want != mtr::VE_NONE)) env.fail(what + ": push " + (r.slverr ? "refused" : "admitted") + ", the model gives code " + std::to_string(want));
      if (want != mtr::VE_NONE) refused_log.push_back(mtr::error_entry(kElPush, want, d.tag, d.type));
    }
  };
  const int n = (c0 + 1) & 0xFF;
  const int ul = mtr::JOB_UL, dl = mtr::JOB_DL;
  run_cases({{ul, c0, 13, 120, true},
             {dl, n, 0, 60, false},
             {dl, n, 0, 40, true},
             {dl, n, 0, 8, false},
             {dl, n, 1, 40, true},
             {ul, n, 0, 128, false},
             {ul, n, 0, kFullSize ? 121 : 124, true},
             {ul, n, 0, 2, true},
             {ul, n, 0, 1, false}});

  // A lead of a whole symbol charges DL jobs two intervals back.
  m.b.cfg[0].dl_lead = uint16_t(sym);
  m.b.write_config(0);
  env.advance_to(n, 0);
  env.strobe_in(sym);
  st.queued = 0;
  const int n1 = (n + 1) & 0xFF;
  run_cases({{ul, n1, 0, 120, true},
             {dl, n1, 2, 60, false},
             {dl, n1, 2, 40, true},
             {dl, n1, 1, 40, true},
             {ul, n, 13, 128, false}});
  env.on_strobe = nullptr;

  std::vector<uint32_t> pushes;
  for (uint32_t e : m.b.read_error_log(0)) {
    if (((e >> 4) & 0xF) == kElPush) pushes.push_back(e);
  }
  if (pushes != refused_log) {
    env.fail(std::to_string(pushes.size()) + " EL_PUSH entries in the error log, expected " + std::to_string(refused_log.size()) +
             (pushes.empty() ? std::string() : ", first " + hex32(pushes[0])));
  }
}

// DL PRECODING OF 1 TO 16 LAYERS OVER THE MASKS AND BUNDLES
// One ZF bank per slot, two DL jobs on it, random TREADY low on every lane.
// Power reports and clip counters are read back after every slot.
void test_dl_layers(Env& env) {
  Multi m(env);
  const int t = 2;
  const int sym = 3000;
  const int nprb = 24;
  m.bring_up(1u << t, sym, [&](int, mtr::TenantCfg& c) {
    dl_tenant(c, true);
    c.nprb = nprb;
  });
  env.watchdog_cycles = 20 * sym;
  env.dl.stall_prob = 0.2;
  mtr::Rng rng(env.seed * 19 + 1);
  mtr::DlOut model(m.b.sz);
  uint32_t all_clips = 0;
  struct Round {
    int layers;
    unsigned mask;
    int bundle;
    int prb0;
    int nprb;
  };
  const std::vector<Round> rounds = {{1, 0x1, mtr::BUN_2, 0, 6},   {2, 0x2, mtr::BUN_4, 1, 9},
                                     {4, 0x4, mtr::BUN_8, 2, 13},  {8, 0x8, mtr::BUN_16, 3, 18},
                                     {16, 0xF, mtr::BUN_4, 0, 8},  {12, 0x5, mtr::BUN_2, 1, 7},
                                     {16, 0xA, mtr::BUN_8, 0, 12}, {3, 0xC, mtr::BUN_16, 5, 16}};
  for (const Round& r : rounds) {
    int groups = 0;
    for (int k = 0; k < 4; ++k) groups += (r.mask >> k) & 1;
    const int layers = std::min(capped_layers(r.layers), groups * m.b.sz.lane_ant());
    if (m.b.cfg[t].bundle != r.bundle) {
      m.b.cfg[t].bundle = r.bundle;
      m.b.write_config(t);
      env.advance_to((env.slot() + 1) & 0xFF, 0);
      env.strobe_in(sym);
    }
    const int s = (env.slot() + 1) & 0xFF;
    EstJob est = m.make_est(t, s, layers, r.mask, r.prb0, r.nprb, rng, mtr::KIND_ZF);
    m.start_est(t, est, true);
    m.finish_est({{t, &est}}, 100000);
    std::vector<DlStream> jobs;
    jobs.reserve(2);
    const int half = std::max(1, r.nprb / 2);
    jobs.push_back(make_dl(m, t, est, s, 0, r.prb0, r.nprb, layers, rng));
    jobs.push_back(make_dl(m, t, est, s, 1, r.prb0 + half - 1, r.nprb - half + 1, layers, rng));
    for (DlStream& j : jobs) expect_and_push(m, j);
    Cues cues;
    cues.dl(jobs[0], (s - 1) & 0xFF, kSymsPerSlot - 1, 64, 0.5);
    cues.dl(jobs[1], s, 0, 16, 0.5);
    cues.arm(m);
    env.advance_to((s - 1) & 0xFF, kSymsPerSlot - 1);
    env.strobe_in(sym);
    run_to_end(m, uint64_t(6) * sym);
    env.on_strobe = nullptr;
    m.b.check_completions(t, 20000);
    for (const DlStream& j : jobs) account_dl(m, model, j, j.job.s.size());
    m.b.check_dl_registers(t, model, fmt("%.0f layers, mask %.0f, bundle code %.0f", layers, r.mask, r.bundle));
    uint32_t clips = 0;
    for (const DlStream& j : jobs) {
      for (uint32_t c : j.job.expected.clips) clips += c;
    }
    all_clips += clips;
    env.note(fmt("%.0f layers on mask %.0f, %.0f-PRB bundles: %.0f clips", layers, r.mask, 2 << r.bundle, clips));
  }
  check_clean(m, t);
  env.note(fmt("dl_ant_m packets checked %.0f, lane cycles waiting on TREADY %.0f, clips %.0f", double(m.b.dl_packets_checked),
               double(env.dl.lane_waits), double(all_clips)));
  if (all_clips == 0) env.fail("no DL sample clipped, the clip counters were not exercised");
}

// DL JOB ABORTED AT ITS DEADLINE
// The job gets one batch and a quarter of the next before L(t). The batch is
// precoded, the quarter never issues, and the packet ends with one all-zero
// entry. The tail after the deadline is discarded without a count.
void test_dl_abort(Env& env) {
  Multi m(env);
  const int sym = 3000;
  const int lead = 500;
  m.bring_up(0x1, sym, [&](int, mtr::TenantCfg& c) {
    dl_tenant(c, false);
    c.nprb = 16;
    c.dl_lead = uint16_t(lead);
  });
  env.watchdog_cycles = 20 * sym;
  env.dl.stall_prob = 0.1;
  mtr::Rng rng(env.seed * 23 + 1);
  mtr::DlOut model(m.b.sz);
  const int s = (env.slot() + 1) & 0xFF;
  EstJob est = m.make_est(0, s, kLay, 0xF, 0, 16, rng, mtr::KIND_ZF);
  m.start_est(0, est, true);
  m.finish_est({{0, &est}}, 100000);

  std::vector<DlStream> jobs;
  jobs.reserve(2);
  jobs.push_back(make_dl(m, 0, est, s, 1, 0, 8, kLay, rng));
  jobs.push_back(make_dl(m, 0, est, s, 3, 2, 12, kLay, rng));
  const size_t sent = 60, kept = 48;
  DlStream& cut = jobs[0];
  cut.jid = m.b.admitted[0] % 16;
  std::vector<mtr::CVec> head(cut.job.s.begin(), cut.job.s.begin() + long(kept));
  mtr::DlResult partial = mtr::dl_job(m.b.sz, cut.job.desc, m.b.cfg[0], est.bank, head, 0, mtr::ST_DEADLINE);
  m.b.expect_dl(0, cut.name + " (deadline)", partial.beats);
  m.b.expect_completion(0, partial.completion, cut.name);
  m.b.push_ok(0, cut.job.desc);
  expect_and_push(m, jobs[1]);

  // The cue of the cut job stops after 60 vectors, the rest follows the deadline.
  Cues cues;
  cues.dl(cut, s, 0, 16, 0.5, sent);
  cues.dl(jobs[1], s, 2, 16, 0.5);
  cues.arm(m);
  auto armed = env.on_strobe;
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    armed(slot, symbol, cycle);
    if (slot != s || symbol != 1) return;
    for (size_t k = sent; k < cut.job.s.size(); ++k) {
      LayVector v;
      v.tenant = 0;
      v.slot = cut.job.desc.slot;
      v.symbol = cut.job.desc.sym;
      v.last = k + 1 == cut.job.s.size();
      for (int l = 0; l < kLay; ++l) {
        v.lay[l].i = int16_t(cut.job.s[k][size_t(l)].re);
        v.lay[l].q = int16_t(cut.job.s[k][size_t(l)].im);
      }
      env.lay.push_at(v, cycle + 16 + k);
    }
  };
  env.advance_to((s - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(sym);
  run_to_end(m, uint64_t(8) * sym);
  env.on_strobe = nullptr;
  m.b.check_completions(0, 20000);
  std::vector<uint32_t> log = m.b.read_error_log(0);
  const uint32_t want = mtr::error_entry(kElJob, mtr::ST_DEADLINE, cut.job.desc.tag, (mtr::JOB_DL << 4) | cut.jid);
  if (log.size() != 1 || log[0] != want) {
    env.fail("error log after the DL deadline: " + (log.empty() ? std::string("empty") : hex32(log[0])) + ", expected " +
             hex32(want) + ", " + std::to_string(log.size()) + " entries");
  }
  check_clean(m, 0, {mtr::ST_DEADLINE});
  if (env.read(tenant_reg(0, kCntAbort + 4 * mtr::ST_DEADLINE)) != 1) env.fail("CNT_ABORT_2 not one");
  account_dl(m, model, cut, kept);
  account_dl(m, model, jobs[1], jobs[1].job.s.size());
  m.b.check_dl_registers(0, model, "after the aborted job and the next one");
}

// TENANT SOFT RESET IN A DL JOB, OTHER TENANT'S UL AND DL UNCHANGED
// Tenant A's DL job of slot n+1 runs in the last symbol of slot n and is reset
// once 40 of its entries have left. B runs an UL job in that symbol and two DL
// jobs of slot n+1, all bit-exact against the model.
void test_dl_soft_reset(Env& env) {
  Multi m(env);
  const int A = 0, B = 1;
  const int sym = 4000;
  m.bring_up(0x3, sym, [&](int t, mtr::TenantCfg& c) {
    dl_tenant(c, t == B);
    c.nprb = 16;
    c.ul_deadline = uint16_t(2 * sym);
  });
  env.watchdog_cycles = 20 * sym;
  env.dl.stall_prob = 0.3;
  m.b.scored[A] = false;
  mtr::Rng rng_a(env.seed * 29 + 1), rng_b(env.seed * 29 + 2);
  mtr::DlOut model(m.b.sz);
  const int n = (env.slot() + 1) & 0xFF, n1 = (env.slot() + 2) & 0xFF;
  EstJob ul_b = m.make_est(B, n, kLay, 0xF, 0, 16, rng_b);
  m.start_est(B, ul_b, true);
  EstJob zf_a = m.make_est(A, n1, kLay, 0xF, 0, 16, rng_a, mtr::KIND_ZF);
  m.start_est(A, zf_a, true);
  m.finish_est({{B, &ul_b}, {A, &zf_a}}, 100000);
  EstJob zf_b = m.make_est(B, n1, capped_layers(8), 0x3, 0, 16, rng_b, mtr::KIND_ZF);
  m.start_est(B, zf_b, true);
  m.finish_est({{B, &zf_b}}, 100000);

  std::vector<Stream> ul;
  ul.reserve(1);
  ul.push_back(m.make_ul(B, ul_b, n, kSymsPerSlot - 1, 0, 16, mtr::MOD_QAM64, rng_b));
  std::vector<DlStream> dl;
  dl.reserve(3);
  dl.push_back(make_dl(m, A, zf_a, n1, 0, 0, 16, kLay, rng_a));
  dl.push_back(make_dl(m, B, zf_b, n1, 0, 0, 16, capped_layers(8), rng_b));
  dl.push_back(make_dl(m, B, zf_b, n1, 1, 4, 10, capped_layers(8), rng_b));
  expect_and_push(m, ul[0]);
  for (DlStream& j : dl) expect_and_push(m, j);
  m.b.completions[A].clear();
  m.b.expected_dl[A].clear();
  Cues cues;
  cues.ul(ul[0], n, kSymsPerSlot - 1, 16, 0.4);
  cues.dl(dl[0], n, kSymsPerSlot - 1, 64, 0.3);
  cues.dl(dl[1], n, kSymsPerSlot - 1, 66, 0.3);
  cues.dl(dl[2], n1, 0, 16, 0.4);
  cues.arm(m);
  env.advance_to(n, kSymsPerSlot - 2);
  env.strobe_in(200);

  // Reset A once 40 of its entries have left dl_ant_m.
  const uint64_t end = env.cycle() + 4 * sym;
  while (env.cycle() < end && !env.failed() && env.dl.tenant_entries[A] < 40) {
    env.step();
    m.b.check_packets();
  }
  if (env.dl.tenant_entries[A] < 40) env.fail("tenant A sent " + std::to_string(env.dl.tenant_entries[A]) + " DL entries before the reset, expected 40");
  env.write(kHostTenRst, 1u << A);
  env.lay.flush_tenant(A);
  m.banks[A].reset();
  env.note("tenant A soft reset in its DL job");
  run_to_end(m, uint64_t(6) * sym);
  env.step(200);
  m.b.check_packets();
  env.on_strobe = nullptr;

  // A's packet: its entries up to the reset, then one all-zero entry with TLAST.
  if (m.b.dl_log[A].size() != 1) {
    env.fail("tenant A sent " + std::to_string(m.b.dl_log[A].size()) + " DL packets, expected one closed by the reset");
  } else {
    const DlRxPacket& p = m.b.dl_log[A][0];
    const std::vector<mtr::DlBeat>& full = dl[0].job.expected.beats;
    env.note("tenant A DL packet of " + std::to_string(p.beats.size()) + " entries");
    if (p.beats.size() < 2 || p.beats.size() > full.size()) env.fail("tenant A DL packet of " + std::to_string(p.beats.size()) + " entries");
    for (size_t k = 0; k + 1 < p.beats.size() && k < full.size(); ++k) {
      bool same = !p.beats[k].last && p.beats[k].user == full[k].user;
      for (int a = 0; a < kAnt && same; ++a) {
        same = p.beats[k].ant[a] == ((uint32_t(uint16_t(full[k].ant[size_t(a)].im)) << 16) | uint16_t(full[k].ant[size_t(a)].re));
      }
      if (!same) {
        env.fail("tenant A DL entry " + std::to_string(k) + " before the reset differs from the model");
        break;
      }
    }
    const DlRxBeat& term = p.beats.back();
    bool zero = true;
    for (int a = 0; a < kAnt; ++a) zero = zero && term.ant[a] == 0;
    if (!zero || !term.last || term.user != full[0].user) env.fail("tenant A terminating entry is not all-zero with TLAST and the job's TUSER");
  }
  m.b.expect_completion(A, mtr::completion_entry(dl[0].job.desc.tag, mtr::ST_RESET, mtr::JOB_DL, 0), "tenant A DL job");
  m.b.check_completions(A, 20000);
  m.b.check_completions(B, 20000);
  check_clean(m, B);
  account_dl(m, model, dl[1], dl[1].job.s.size());
  account_dl(m, model, dl[2], dl[2].job.s.size());
  m.b.check_dl_registers(B, model, "tenant B");
  if (env.read(tenant_reg(A, kDlReport)) != 0) env.fail("tenant A latched a power report for its reset job");
}

// UL OF SLOT N AND DL OF SLOT N+1 AT THE BOUNDARY
// Each tenant binds its MMSE bank of slot n for UL jobs of symbols 12 and 13
// and its ZF bank of slot n+1 for DL jobs of symbols 0 and 1, which run in
// symbols 13 and 0. Both tenants run alone and together, with the same data.
struct Outputs {
  std::vector<std::vector<uint32_t>> llr[2];
  std::vector<std::vector<uint32_t>> dl[2];
};

Outputs run_boundary(Env& env, unsigned mask) {
  Multi m(env);
  const int sym = 3000;
  const int prbs[2] = {24, 16};
  const int layers[2] = {kLay, kLay / 2};
  m.bring_up(mask, sym, [&](int t, mtr::TenantCfg& c) {
    dl_tenant(c, t == 1);
    c.nprb = prbs[t];
    c.ul_deadline = uint16_t(2 * sym);
    c.cmem_base = m.b.sz.cmem_depth() / 2 * t;
    c.cmem_limit = m.b.sz.cmem_depth() / 2 * (t + 1);
    c.aing_base = 1024 * t;
    c.aing_size = 1024;
    c.ling_base = 256 * t;
    c.ling_size = 256;
    c.egr_base = 2048 * t;
    c.egr_size = 2048;
  });
  env.watchdog_cycles = 20 * sym;
  env.dl.stall_prob = 0.1;
  env.sink.stall_prob = 0.1;
  const int n = (env.slot() + 1) & 0xFF, n1 = (env.slot() + 2) & 0xFF;
  std::vector<Stream> ul;
  std::vector<DlStream> dl;
  ul.reserve(4);
  dl.reserve(4);
  std::vector<EstJob> est;
  est.reserve(4);
  Cues cues;
  for (int t = 0; t < 2; ++t) {
    mtr::Rng rng(env.seed * 37 + uint64_t(t));
    est.push_back(m.make_est(t, n, layers[t], 0xF, 0, prbs[t], rng));
    est.push_back(m.make_est(t, n1, layers[t], 0xF, 0, prbs[t], rng, mtr::KIND_ZF));
    if (!((mask >> t) & 1)) continue;
    EstJob& mmse = est[est.size() - 2];
    EstJob& zf = est.back();
    m.start_est(t, mmse, true);
    m.finish_est({{t, &mmse}}, 100000);
    m.start_est(t, zf, true);
    m.finish_est({{t, &zf}}, 100000);
    for (int k = 0; k < 2; ++k) {
      ul.push_back(m.make_ul(t, mmse, n, 12 + k, k, prbs[t] - 2 * k, (t + k) % 4, rng));
      cues.ul(ul.back(), n, 12 + k, uint64_t(16 + t), 0.4);
    }
    for (int k = 0; k < 2; ++k) {
      dl.push_back(make_dl(m, t, zf, n1, k, k, prbs[t] - k, layers[t], rng));
      const auto at = previous_symbol(n1, k);
      cues.dl(dl.back(), at.first, at.second, uint64_t(64 + t), 0.4);
    }
  }
  for (Stream& s : ul) expect_and_push(m, s);
  for (DlStream& s : dl) expect_and_push(m, s);
  cues.arm(m);
  env.advance_to(n, 11);
  env.strobe_in(200);
  run_to_end(m, uint64_t(8) * sym);
  env.on_strobe = nullptr;
  Outputs out;
  for (int t = 0; t < 2; ++t) {
    if (!((mask >> t) & 1)) continue;
    m.b.check_completions(t, 20000);
    check_clean(m, t);
    for (const LlrPacket& p : m.b.received_log[t]) {
      std::vector<uint32_t> words;
      for (const LlrBeat& beat : p.beats) words.insert(words.end(), beat.data, beat.data + kBeatWords);
      words.push_back(uint32_t(p.status));
      out.llr[t].push_back(words);
    }
    for (const DlRxPacket& p : m.b.dl_log[t]) {
      std::vector<uint32_t> words;
      for (const DlRxBeat& beat : p.beats) {
        words.insert(words.end(), beat.ant, beat.ant + kAnt);
        words.push_back(uint32_t(beat.user) | (uint32_t(beat.last) << 16));
      }
      out.dl[t].push_back(words);
    }
  }
  return out;
}

void test_ul_dl_boundary(Env& env) {
  Outputs alone[2] = {run_boundary(env, 0x1), run_boundary(env, 0x2)};
  Outputs both = run_boundary(env, 0x3);
  for (int t = 0; t < 2; ++t) {
    if (both.llr[t] != alone[t].llr[t]) env.fail("tenant " + std::to_string(t) + " LLR packets differ from the tenant alone");
    if (both.dl[t] != alone[t].dl[t]) env.fail("tenant " + std::to_string(t) + " DL packets differ from the tenant alone");
  }
}

// ANOTHER TENANT'S EST_S LOAD AND THE BANK A DL JOB BINDS
// Tenant A offers 69 groups on est_s ahead of B's groups for slot n+1. B's
// build must still end before its deadline, so B's DL job of symbol 0 of slot
// n+1 precodes with the new bank and its job of symbol 13 of slot n with the old.
// A bank of the layout build holds 16 groups, so A offers 16 there.
void test_dl_est_load(Env& env) {
  Multi m(env);
  const int A = 0, B = 1;
  const int sym = 3000;
  const int a_prbs = kFullSize ? 273 : 64;
  m.bring_up(0x3, sym, [&](int t, mtr::TenantCfg& c) {
    dl_tenant(c, false);
    c.nprb = t == A ? a_prbs : 32;
    c.fbud = 80;
  });
  env.watchdog_cycles = 30 * sym;
  env.dl.stall_prob = 0.1;
  mtr::Rng rng_a(env.seed * 41 + 1), rng_b(env.seed * 41 + 2);
  const int n = (env.slot() + 1) & 0xFF, n1 = (env.slot() + 2) & 0xFF;
  EstJob old_bank = m.make_est(B, n, kLay, 0xF, 0, 32, rng_b, mtr::KIND_ZF);
  m.start_est(B, old_bank, true);
  m.finish_est({{B, &old_bank}}, 100000);
  std::vector<DlStream> dl;
  dl.reserve(2);
  dl.push_back(make_dl(m, B, old_bank, n, kSymsPerSlot - 1, 0, 32, kLay, rng_b));
  expect_and_push(m, dl[0]);

  env.advance_to(n, 0);
  env.strobe_in(sym);
  EstJob load = m.make_est(A, n1, kLay, 0xF, 0, a_prbs, rng_a);
  EstJob new_bank = m.make_est(B, n1, kLay, 0xF, 0, 32, rng_b, mtr::KIND_ZF);
  dl.push_back(make_dl(m, B, new_bank, n1, 0, 0, 32, kLay, rng_b));
  Cues cues;
  cues.dl(dl[0], n, kSymsPerSlot - 2, 16, 0.5);
  cues.dl(dl[1], n, kSymsPerSlot - 1, 64, 0.5);
  cues.arm(m);
  m.start_est(A, load, true);
  m.start_est(B, new_bank, true);
  const uint64_t offered = env.cycle();
  expect_and_push(m, dl[1]);
  m.finish_est({{A, &load}}, uint64_t(13) * sym);
  m.await_est(B, uint64_t(13) * sym);
  env.note(fmt("both banks of slot n+1 done %.0f cycles after the estimates were offered, symbol %.0f of slot n",
               double(env.cycle() - offered), env.symbol()));
  run_to_end(m, uint64_t(16) * sym);
  env.on_strobe = nullptr;
  m.b.check_completions(B, 20000);
  if (env.read(tenant_reg(B, kCntAbort + 4 * mtr::ST_DEADLINE)) != 0) env.fail("tenant B EST of slot n+1 missed its deadline");
  check_clean(m, A);
  check_clean(m, B);
}

// DL_ANT_M STALLED ACROSS A DL DEADLINE, UL OF THE OTHER TENANT UNCHANGED
// Every TREADY of dl_ant_m stays low from before A's DL job until after its
// deadline. The DL FIFO fills, A's job ends with DEADLINE and its packet holds
// the vectors written before, then one all-zero entry. B's UL jobs in the same
// symbols must match the model and stay within the reserved-share bound.
void test_dl_stall_ul(Env& env) {
  Multi m(env);
  const int A = 0, B = 1;
  const int sym = 3000;
  m.bring_up(0x3, sym, [&](int t, mtr::TenantCfg& c) {
    dl_tenant(c, false);
    c.nprb = 16;
    c.ul_deadline = uint16_t(2 * sym);
  });
  env.watchdog_cycles = 20 * sym;
  m.b.scored[A] = false;
  mtr::Rng rng_a(env.seed * 43 + 1), rng_b(env.seed * 43 + 2);
  const int s = (env.slot() + 1) & 0xFF;
  EstJob zf = m.make_est(A, s, kLay, 0xF, 0, 16, rng_a, mtr::KIND_ZF);
  EstJob mmse = m.make_est(B, s, kLay, 0xF, 0, 16, rng_b);
  m.start_est(A, zf, true);
  m.start_est(B, mmse, true);
  m.finish_est({{A, &zf}, {B, &mmse}}, 100000);

  std::vector<DlStream> dl;
  dl.reserve(1);
  dl.push_back(make_dl(m, A, zf, s, 2, 0, 16, kLay, rng_a));
  expect_and_push(m, dl[0]);
  m.b.expected_dl[A].clear();
  m.b.completions[A].clear();
  std::vector<Stream> ul;
  ul.reserve(3);
  Cues cues;
  for (int k = 0; k < 3; ++k) {
    ul.push_back(m.make_ul(B, mmse, s, k, 0, 16, (k + 1) % 4, rng_b));
    cues.ul(ul.back(), s, k, 16, 0.5);
    expect_and_push(m, ul.back());
  }
  cues.dl(dl[0], s, 1, 16, 0.5);
  cues.arm(m);
  env.advance_to((s - 1) & 0xFF, kSymsPerSlot - 1);
  env.dl.hold = true;
  env.strobe_in(sym);
  env.wait_until([&] { return env.slot() == s && env.symbol() == 2; }, uint64_t(4) * sym, "strobe of A's DL deadline");
  env.step(200);
  env.dl.hold = false;
  env.note("dl_ant_m released");
  run_to_end(m, uint64_t(6) * sym);
  env.step(200);
  m.b.check_packets();
  env.on_strobe = nullptr;

  if (m.b.dl_log[A].size() != 1) {
    env.fail("tenant A sent " + std::to_string(m.b.dl_log[A].size()) + " DL packets, expected one cut by the deadline");
  } else {
    const DlRxPacket p = m.b.dl_log[A][0];
    const size_t written = p.beats.size() - 1;
    env.note("tenant A DL packet: " + std::to_string(written) + " vectors before the deadline, then the terminating entry");
    // A DL batch is chosen only when the FIFO has room for all of it. With b
    // batches of v written, two entries sit in the lane registers and one is
    // reserved, so the room is DLQ_DEPTH - (b v - 2) - 1, and batches start
    // while b v <= DLQ_DEPTH + 1 - v.
    constexpr int kDlqDepth = 128;
    const auto batches = mtr::job_batch_list(dl[0].job.desc, m.b.cfg[A]);
    size_t fit = 0;
    for (const auto& batch : batches) {
      if (int(fit) + batch.nvec > kDlqDepth + 1) break;
      fit += size_t(batch.nvec);
    }
    if (written != fit) {
      env.fail("tenant A DL packet of " + std::to_string(p.beats.size()) + " entries, expected the " +
               std::to_string(fit) + " vectors of the batches that fit the FIFO and the terminating entry");
    }
    std::vector<mtr::CVec> head(dl[0].job.s.begin(), dl[0].job.s.begin() + long(std::min(written, dl[0].job.s.size())));
    mtr::DlResult cut = mtr::dl_job(m.b.sz, dl[0].job.desc, m.b.cfg[A], zf.bank, head, A, mtr::ST_DEADLINE);
    ExpectedDl want{dl[0].name + " (deadline)", cut.beats};
    m.b.expected_dl[A].push_back(want);
    m.b.scored[A] = true;
    m.b.dl_log[A].clear();
    env.dl.packets[A].push_back(p);
    m.b.check_dl();
  }
  m.b.expect_completion(A, mtr::completion_entry(dl[0].job.desc.tag, mtr::ST_DEADLINE, mtr::JOB_DL, 0), dl[0].name);
  m.b.check_completions(A, 20000);
  m.b.check_completions(B, 20000);
  check_clean(m, B);
  mtr::LatencyAllowance allow;
  allow.wait = mtr::first_op_bound(m.b.sz, false);
  allow.beat_cycles = 2;
  int worst = 1 << 30;
  for (const Stream& j : ul) {
    const LlrPacket* p = m.packet_of(B, size_t(j.order));
    if (p) worst = std::min(worst, m.check_latency(j, *p, allow, "dl stall"));
  }
  env.note(fmt("MEASURE dl_stall_ul: tenant B smallest margin to the reserved-share bound %.0f cycles", worst));
}

}  // namespace

const std::vector<TestCase>& downlink_tests() {
  static const std::vector<TestCase> tests = {
      {"charge_ul_dl", test_charge_ul_dl},
      {"dl_layers", test_dl_layers},
      {"dl_abort", test_dl_abort},
      {"dl_soft_reset", test_dl_soft_reset},
      {"ul_dl_boundary", test_ul_dl_boundary},
      {"dl_est_load", test_dl_est_load},
      {"dl_stall_ul", test_dl_stall_ul},
  };
  return tests;
}

}  // namespace tb
